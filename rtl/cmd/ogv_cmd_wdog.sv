// ogv_cmd_wdog: command watchdog.
// Function : counts consecutive cycles in which the oldest command makes no
//            progress. The oldest command is the completion-queue head while
//            the completion queue is busy (progress: a commit), else the
//            oldest command in the front end (progress: issue accepts a uop).
//            With nothing in flight the count is cleared. When the count
//            reaches the limit (0 disables) one fault report is sent and
//            expired_o is set until reset; the count then holds until the
//            next progress or idle cycle, so one stall gives one report.
//            fe_hit_o marks an expiry of a front-end stall (completion queue
//            not busy): the front end completes the held command MCHECK. The
//            register block's STATUS.WATCHDOG follows the safety manager's
//            watchdog syndrome bit, which software clears.
// Latency  : the report is registered: valid the cycle after the count
//            reaches the limit.
// Handshake: the fault report is a one-cycle valid pulse.
module ogv_cmd_wdog (
    // clock and reset
    input  logic                   clk,
    input  logic                   rst_ni,
    // limit in cycles (0: watchdog off)
    input  logic            [31:0] limit_i,
    // progress events
    input  logic                   fe_pending_i,  // a command waits in the queue or decode stage
    input  logic                   fe_accept_i,   // issue accepted a uop this cycle
    input  logic                   cq_busy_i,     // the completion queue holds an instruction
    input  logic                   commit_i,      // an instruction committed this cycle
    // fault report to the safety manager
           ogv_fault_if.src        fault,
    output logic                   expired_o,     // an expiry since reset
    output logic                   fe_hit_o       // expiry now, of a front-end stall
);

  logic [31:0] cnt_q;
  logic [31:0] cnt_d;
  logic        fired_q;  // this stall episode has been reported
  logic        fired_d;
  logic        stall;
  logic        hit;
  logic        fault_q;
  logic        expired_q;

  // Stall of the oldest command in this cycle.
  always_comb begin
    if (cq_busy_i) stall = !commit_i;
    else stall = fe_pending_i && !fe_accept_i;
  end

  assign hit = stall && !fired_q && (limit_i != '0) && (cnt_q + 1'b1 >= limit_i);

  always_comb begin
    cnt_d   = cnt_q;
    fired_d = fired_q;
    if (!stall || limit_i == '0) begin
      cnt_d   = '0;
      fired_d = 1'b0;
    end else if (hit) begin
      fired_d = 1'b1;
    end else if (!fired_q) begin
      cnt_d = cnt_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      cnt_q     <= '0;
      fired_q   <= 1'b0;
      fault_q   <= 1'b0;
      expired_q <= 1'b0;
    end else begin
      cnt_q     <= cnt_d;
      fired_q   <= fired_d;
      fault_q   <= hit;
      expired_q <= expired_q || hit;
    end
  end

  // Only the source identifies a watchdog report: pipe, lane, block and sub
  // locate residue reports and read zero here (block code 0 is the lowest
  // residue block code; the package defines no code for "no block").
  assign fault.valid = fault_q;
  assign fault.info = '{
          src: ogv_pkg::FSRC_WATCHDOG,
          pipe: '0,
          lane: '0,
          block: ogv_pkg::BLK_FORMAT,
          sub: 1'b0
      };
  assign expired_o = expired_q;
  assign fe_hit_o = hit && !cq_busy_i;

endmodule
