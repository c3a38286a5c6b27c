// common_bind: binds the common-cell checkers into every instance of the
// FIFOs, arbiters, credit counters and clock-crossing synchronizers
// (simulation with assertions on).
// Function : bind statements at compilation-unit scope, so compiling this
//            file (after the cells and checkers) is enough.
// Latency  : none.
// Handshake: none.
// The FIFO checker's ports have the names of the FIFOs' ports.
bind ogv_fifo ogv_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (.*);

bind ogv_fifo_ram ogv_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (.*);

bind ogv_arb_rr ogv_arb_chk #(
    .N          (N),
    .ROUND_ROBIN(1'b1)
) u_arb_chk (
    .clk        (clk),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .adv_i      (adv_i),
    .gnt_o      (gnt_o),
    .gnt_idx_o  (gnt_idx_o),
    .gnt_valid_o(gnt_valid_o)
);

bind ogv_arb_fixed ogv_arb_chk #(
    .N          (N),
    .ROUND_ROBIN(1'b0),
    .CLOCKED    (1'b0)
) u_arb_chk (
    .clk        (1'b0),
    .rst_ni     (1'b1),
    .req_i      (req_i),
    .adv_i      (1'b0),
    .gnt_o      (gnt_o),
    .gnt_idx_o  (gnt_idx_o),
    .gnt_valid_o(gnt_valid_o)
);

bind ogv_credit ogv_credit_chk #(
    .MAX (MAX),
    .INIT(INIT)
) u_credit_chk (
    .clk    (clk),
    .rst_ni (rst_ni),
    .take_i (take_i),
    .give_i (give_i),
    .avail_o(avail_o),
    .count_o(count_o)
);

bind ogv_sync_pulse ogv_sync_pulse_chk u_sync_pulse_chk (
    .src_clk     (src_clk),
    .src_rst_ni  (src_rst_ni),
    .pulse_i     (pulse_i),
    .src_toggle_q(src_toggle_q),
    .dst_clk     (dst_clk),
    .dst_rst_ni  (dst_rst_ni),
    .dst_toggle_q(dst_toggle_q),
    .pulse_o     (pulse_o)
);

bind ogv_sync_handshake ogv_sync_handshake_chk #(
    .WIDTH(WIDTH)
) u_sync_handshake_chk (
    .src_clk    (src_clk),
    .src_rst_ni (src_rst_ni),
    .src_valid_i(src_valid_i),
    .src_ready_o(src_ready_o),
    .src_req_q  (src_req_q),
    .src_ack    (src_ack),
    .src_data_q (src_data_q),
    .dst_clk    (dst_clk),
    .dst_rst_ni (dst_rst_ni),
    .dst_new    (dst_new),
    .dst_valid_o(dst_valid_o),
    .dst_data_o (dst_data_o)
);
