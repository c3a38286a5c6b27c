// ogv_cells_tb: test harness of all common cells in one build.
// Function : the three cell harnesses (ogv_comb_tb, ogv_arb_tb, ogv_sync_tb)
//            and every parameter set that the unit tests build as its own top
//            level (ogv_fifo, ogv_fifo_ram, ogv_ram_1rw, ogv_ram_1wnr,
//            ogv_credit), side by side, each with its own flat ports named
//            <variant>_<port> (<harness>_<port> for the harnesses), so that
//            one build serves the CI runs of every common-cell test. The
//            FIFOs, the RAMs and the credit counters each share one clock
//            (and reset); the harnesses keep their own clocks.
// Latency  : as the cells.
// Handshake: as the cells.
module ogv_cells_tb (
    // clocks and resets
    input  logic               fifo_clk,
    input  logic               fifo_rst_ni,
    input  logic               ram_clk,
    input  logic               credit_clk,
    input  logic               credit_rst_ni,
    // ogv_comb_tb (ports of the harness, prefixed comb_)
    input  logic [ 63:0]       comb_enc_data_i,
    output logic [  7:0]       comb_enc_check_o,
    input  logic [ 63:0]       comb_dec_data_i,
    input  logic [  7:0]       comb_dec_check_i,
    output logic [ 63:0]       comb_dec_data_o,
    output logic               comb_dec_ce_o,
    output logic               comb_dec_ue_o,
    output logic [  7:0]       comb_dec_syndrome_o,
    input  logic [ 63:0]       comb_res64_data_i,
    output logic [  3:0]       comb_res64_res_o,
    input  logic [ 26:0]       comb_res27_data_i,
    output logic [  3:0]       comb_res27_res_o,
    input  logic [  3:0]       comb_res4_data_i,
    output logic [  3:0]       comb_res4_res_o,
    input  logic [ 63:0]       comb_lzc64_data_i,
    output logic [  6:0]       comb_lzc64_cnt_o,
    output logic               comb_lzc64_zero_o,
    input  logic [ 52:0]       comb_lzc53_data_i,
    output logic [  5:0]       comb_lzc53_cnt_o,
    output logic               comb_lzc53_zero_o,
    input  logic               comb_lzc1_data_i,
    output logic               comb_lzc1_cnt_o,
    output logic               comb_lzc1_zero_o,
    // ogv_arb_tb (ports of the harness, prefixed arb_)
    input  logic               arb_clk,
    input  logic               arb_rst_ni,
    input  logic [  4:0]       arb_req_i,
    input  logic               arb_adv_i,
    output logic [  4:0]       arb_gnt_o,
    output logic [  2:0]       arb_gnt_idx_o,
    output logic               arb_gnt_valid_o,
    output logic [  4:0]       arb_fix_gnt_o,
    output logic [  2:0]       arb_fix_gnt_idx_o,
    output logic               arb_fix_gnt_valid_o,
    output logic [  3:0]       arb_rr4_gnt_o,
    output logic [  1:0]       arb_rr4_gnt_idx_o,
    output logic               arb_rr4_gnt_valid_o,
    output logic               arb_rr1_gnt_o,
    output logic               arb_rr1_gnt_idx_o,
    output logic               arb_rr1_gnt_valid_o,
    // ogv_sync_tb (ports of the harness, prefixed sync_)
    input  logic               sync_src_clk,
    input  logic               sync_src_arst_ni,
    input  logic               sync_src_level_i,
    input  logic               sync_src_pulse_i,
    input  logic               sync_src_valid_i,
    output logic               sync_src_ready_o,
    input  logic [ 15:0]       sync_src_data_i,
    output logic               sync_src_rst_no,
    input  logic               sync_dst_clk,
    input  logic               sync_dst_arst_ni,
    output logic               sync_dst_level_o,
    output logic               sync_dst_pulse_o,
    output logic               sync_dst_valid_o,
    output logic [ 15:0]       sync_dst_data_o,
    output logic               sync_dst_rst_no,
    input  logic               sync_gate_en_i,
    input  logic               sync_gate_test_en_i,
    output logic               sync_gated_clk_o,
    // ogv_fifo WIDTH 12 DEPTH 5
    input  logic               fifo_d5_flush_i,
    input  logic               fifo_d5_push_i,
    input  logic [ 11:0]       fifo_d5_wdata_i,
    output logic               fifo_d5_full_o,
    input  logic               fifo_d5_pop_i,
    output logic [ 11:0]       fifo_d5_rdata_o,
    output logic               fifo_d5_empty_o,
    output logic [  2:0]       fifo_d5_count_o,
    // ogv_fifo WIDTH 8 DEPTH 1
    input  logic               fifo_d1_flush_i,
    input  logic               fifo_d1_push_i,
    input  logic [  7:0]       fifo_d1_wdata_i,
    output logic               fifo_d1_full_o,
    input  logic               fifo_d1_pop_i,
    output logic [  7:0]       fifo_d1_rdata_o,
    output logic               fifo_d1_empty_o,
    output logic               fifo_d1_count_o,
    // ogv_fifo_ram WIDTH 16 DEPTH 7
    input  logic               fifo_ram_d7_flush_i,
    input  logic               fifo_ram_d7_push_i,
    input  logic [ 15:0]       fifo_ram_d7_wdata_i,
    output logic               fifo_ram_d7_full_o,
    input  logic               fifo_ram_d7_pop_i,
    output logic [ 15:0]       fifo_ram_d7_rdata_o,
    output logic               fifo_ram_d7_empty_o,
    output logic [  2:0]       fifo_ram_d7_count_o,
    // ogv_fifo_ram WIDTH 16 DEPTH 1
    input  logic               fifo_ram_d1_flush_i,
    input  logic               fifo_ram_d1_push_i,
    input  logic [ 15:0]       fifo_ram_d1_wdata_i,
    output logic               fifo_ram_d1_full_o,
    input  logic               fifo_ram_d1_pop_i,
    output logic [ 15:0]       fifo_ram_d1_rdata_o,
    output logic               fifo_ram_d1_empty_o,
    output logic               fifo_ram_d1_count_o,
    // ogv_fifo_ram WIDTH 64 DEPTH 16 FORCE_MACRO
    input  logic               fifo_ram_macro_flush_i,
    input  logic               fifo_ram_macro_push_i,
    input  logic [ 63:0]       fifo_ram_macro_wdata_i,
    output logic               fifo_ram_macro_full_o,
    input  logic               fifo_ram_macro_pop_i,
    output logic [ 63:0]       fifo_ram_macro_rdata_o,
    output logic               fifo_ram_macro_empty_o,
    output logic [  4:0]       fifo_ram_macro_count_o,
    // ogv_fifo_ram WIDTH 64 DEPTH 96
    input  logic               fifo_ram_big_flush_i,
    input  logic               fifo_ram_big_push_i,
    input  logic [ 63:0]       fifo_ram_big_wdata_i,
    output logic               fifo_ram_big_full_o,
    input  logic               fifo_ram_big_pop_i,
    output logic [ 63:0]       fifo_ram_big_rdata_o,
    output logic               fifo_ram_big_empty_o,
    output logic [  6:0]       fifo_ram_big_count_o,
    // ogv_ram_1rw WIDTH 32 DEPTH 24
    input  logic               ram_1rw_flop_en_i,
    input  logic               ram_1rw_flop_we_i,
    input  logic [  4:0]       ram_1rw_flop_addr_i,
    input  logic [ 31:0]       ram_1rw_flop_wdata_i,
    output logic [ 31:0]       ram_1rw_flop_rdata_o,
    // ogv_ram_1rw WIDTH 40 DEPTH 100 FORCE_MACRO
    input  logic               ram_1rw_macro_en_i,
    input  logic               ram_1rw_macro_we_i,
    input  logic [  6:0]       ram_1rw_macro_addr_i,
    input  logic [ 39:0]       ram_1rw_macro_wdata_i,
    output logic [ 39:0]       ram_1rw_macro_rdata_o,
    // ogv_ram_1rw WIDTH 256 DEPTH 128
    input  logic               ram_1rw_big_en_i,
    input  logic               ram_1rw_big_we_i,
    input  logic [  6:0]       ram_1rw_big_addr_i,
    input  logic [255:0]       ram_1rw_big_wdata_i,
    output logic [255:0]       ram_1rw_big_rdata_o,
    // ogv_ram_1wnr WIDTH 72 DEPTH 32 NREAD 4
    input  logic               ram_1wnr_flop_we_i,
    input  logic [  4:0]       ram_1wnr_flop_waddr_i,
    input  logic [ 71:0]       ram_1wnr_flop_wdata_i,
    input  logic [  3:0]       ram_1wnr_flop_re_i,
    input  logic [  3:0][ 4:0] ram_1wnr_flop_raddr_i,
    output logic [  3:0][71:0] ram_1wnr_flop_rdata_o,
    // ogv_ram_1wnr WIDTH 72 DEPTH 32 NREAD 4 FORCE_MACRO
    input  logic               ram_1wnr_macro_we_i,
    input  logic [  4:0]       ram_1wnr_macro_waddr_i,
    input  logic [ 71:0]       ram_1wnr_macro_wdata_i,
    input  logic [  3:0]       ram_1wnr_macro_re_i,
    input  logic [  3:0][ 4:0] ram_1wnr_macro_raddr_i,
    output logic [  3:0][71:0] ram_1wnr_macro_rdata_o,
    // ogv_ram_1wnr WIDTH 64 DEPTH 200 NREAD 2
    input  logic               ram_1wnr_rows_we_i,
    input  logic [  7:0]       ram_1wnr_rows_waddr_i,
    input  logic [ 63:0]       ram_1wnr_rows_wdata_i,
    input  logic [  1:0]       ram_1wnr_rows_re_i,
    input  logic [  1:0][ 7:0] ram_1wnr_rows_raddr_i,
    output logic [  1:0][63:0] ram_1wnr_rows_rdata_o,
    // ogv_credit MAX 6 INIT 6
    input  logic               credit_m6_take_i,
    input  logic               credit_m6_give_i,
    output logic               credit_m6_avail_o,
    output logic [  2:0]       credit_m6_count_o,
    // ogv_credit MAX 8 INIT 0
    input  logic               credit_m8_i0_take_i,
    input  logic               credit_m8_i0_give_i,
    output logic               credit_m8_i0_avail_o,
    output logic [  3:0]       credit_m8_i0_count_o
);

  ogv_comb_tb u_comb (
      .enc_data_i    (comb_enc_data_i),
      .enc_check_o   (comb_enc_check_o),
      .dec_data_i    (comb_dec_data_i),
      .dec_check_i   (comb_dec_check_i),
      .dec_data_o    (comb_dec_data_o),
      .dec_ce_o      (comb_dec_ce_o),
      .dec_ue_o      (comb_dec_ue_o),
      .dec_syndrome_o(comb_dec_syndrome_o),
      .res64_data_i  (comb_res64_data_i),
      .res64_res_o   (comb_res64_res_o),
      .res27_data_i  (comb_res27_data_i),
      .res27_res_o   (comb_res27_res_o),
      .res4_data_i   (comb_res4_data_i),
      .res4_res_o    (comb_res4_res_o),
      .lzc64_data_i  (comb_lzc64_data_i),
      .lzc64_cnt_o   (comb_lzc64_cnt_o),
      .lzc64_zero_o  (comb_lzc64_zero_o),
      .lzc53_data_i  (comb_lzc53_data_i),
      .lzc53_cnt_o   (comb_lzc53_cnt_o),
      .lzc53_zero_o  (comb_lzc53_zero_o),
      .lzc1_data_i   (comb_lzc1_data_i),
      .lzc1_cnt_o    (comb_lzc1_cnt_o),
      .lzc1_zero_o   (comb_lzc1_zero_o)
  );

  ogv_arb_tb #(
      .N(5)
  ) u_arb (
      .clk            (arb_clk),
      .rst_ni         (arb_rst_ni),
      .req_i          (arb_req_i),
      .adv_i          (arb_adv_i),
      .gnt_o          (arb_gnt_o),
      .gnt_idx_o      (arb_gnt_idx_o),
      .gnt_valid_o    (arb_gnt_valid_o),
      .fix_gnt_o      (arb_fix_gnt_o),
      .fix_gnt_idx_o  (arb_fix_gnt_idx_o),
      .fix_gnt_valid_o(arb_fix_gnt_valid_o),
      .rr4_gnt_o      (arb_rr4_gnt_o),
      .rr4_gnt_idx_o  (arb_rr4_gnt_idx_o),
      .rr4_gnt_valid_o(arb_rr4_gnt_valid_o),
      .rr1_gnt_o      (arb_rr1_gnt_o),
      .rr1_gnt_idx_o  (arb_rr1_gnt_idx_o),
      .rr1_gnt_valid_o(arb_rr1_gnt_valid_o)
  );

  ogv_sync_tb u_sync (
      .src_clk       (sync_src_clk),
      .src_arst_ni   (sync_src_arst_ni),
      .src_level_i   (sync_src_level_i),
      .src_pulse_i   (sync_src_pulse_i),
      .src_valid_i   (sync_src_valid_i),
      .src_ready_o   (sync_src_ready_o),
      .src_data_i    (sync_src_data_i),
      .src_rst_no    (sync_src_rst_no),
      .dst_clk       (sync_dst_clk),
      .dst_arst_ni   (sync_dst_arst_ni),
      .dst_level_o   (sync_dst_level_o),
      .dst_pulse_o   (sync_dst_pulse_o),
      .dst_valid_o   (sync_dst_valid_o),
      .dst_data_o    (sync_dst_data_o),
      .dst_rst_no    (sync_dst_rst_no),
      .gate_en_i     (sync_gate_en_i),
      .gate_test_en_i(sync_gate_test_en_i),
      .gated_clk_o   (sync_gated_clk_o)
  );

  ogv_fifo #(
      .WIDTH(12),
      .DEPTH(5)
  ) u_fifo_d5 (
      .clk    (fifo_clk),
      .rst_ni (fifo_rst_ni),
      .flush_i(fifo_d5_flush_i),
      .push_i (fifo_d5_push_i),
      .wdata_i(fifo_d5_wdata_i),
      .full_o (fifo_d5_full_o),
      .pop_i  (fifo_d5_pop_i),
      .rdata_o(fifo_d5_rdata_o),
      .empty_o(fifo_d5_empty_o),
      .count_o(fifo_d5_count_o)
  );

  ogv_fifo #(
      .WIDTH(8),
      .DEPTH(1)
  ) u_fifo_d1 (
      .clk    (fifo_clk),
      .rst_ni (fifo_rst_ni),
      .flush_i(fifo_d1_flush_i),
      .push_i (fifo_d1_push_i),
      .wdata_i(fifo_d1_wdata_i),
      .full_o (fifo_d1_full_o),
      .pop_i  (fifo_d1_pop_i),
      .rdata_o(fifo_d1_rdata_o),
      .empty_o(fifo_d1_empty_o),
      .count_o(fifo_d1_count_o)
  );

  ogv_fifo_ram #(
      .WIDTH(16),
      .DEPTH(7),
      .FORCE_MACRO(1'b0)
  ) u_fifo_ram_d7 (
      .clk    (fifo_clk),
      .rst_ni (fifo_rst_ni),
      .flush_i(fifo_ram_d7_flush_i),
      .push_i (fifo_ram_d7_push_i),
      .wdata_i(fifo_ram_d7_wdata_i),
      .full_o (fifo_ram_d7_full_o),
      .pop_i  (fifo_ram_d7_pop_i),
      .rdata_o(fifo_ram_d7_rdata_o),
      .empty_o(fifo_ram_d7_empty_o),
      .count_o(fifo_ram_d7_count_o)
  );

  ogv_fifo_ram #(
      .WIDTH(16),
      .DEPTH(1),
      .FORCE_MACRO(1'b0)
  ) u_fifo_ram_d1 (
      .clk    (fifo_clk),
      .rst_ni (fifo_rst_ni),
      .flush_i(fifo_ram_d1_flush_i),
      .push_i (fifo_ram_d1_push_i),
      .wdata_i(fifo_ram_d1_wdata_i),
      .full_o (fifo_ram_d1_full_o),
      .pop_i  (fifo_ram_d1_pop_i),
      .rdata_o(fifo_ram_d1_rdata_o),
      .empty_o(fifo_ram_d1_empty_o),
      .count_o(fifo_ram_d1_count_o)
  );

  ogv_fifo_ram #(
      .WIDTH(64),
      .DEPTH(16),
      .FORCE_MACRO(1'b1)
  ) u_fifo_ram_macro (
      .clk    (fifo_clk),
      .rst_ni (fifo_rst_ni),
      .flush_i(fifo_ram_macro_flush_i),
      .push_i (fifo_ram_macro_push_i),
      .wdata_i(fifo_ram_macro_wdata_i),
      .full_o (fifo_ram_macro_full_o),
      .pop_i  (fifo_ram_macro_pop_i),
      .rdata_o(fifo_ram_macro_rdata_o),
      .empty_o(fifo_ram_macro_empty_o),
      .count_o(fifo_ram_macro_count_o)
  );

  ogv_fifo_ram #(
      .WIDTH(64),
      .DEPTH(96),
      .FORCE_MACRO(1'b0)
  ) u_fifo_ram_big (
      .clk    (fifo_clk),
      .rst_ni (fifo_rst_ni),
      .flush_i(fifo_ram_big_flush_i),
      .push_i (fifo_ram_big_push_i),
      .wdata_i(fifo_ram_big_wdata_i),
      .full_o (fifo_ram_big_full_o),
      .pop_i  (fifo_ram_big_pop_i),
      .rdata_o(fifo_ram_big_rdata_o),
      .empty_o(fifo_ram_big_empty_o),
      .count_o(fifo_ram_big_count_o)
  );

  ogv_ram_1rw #(
      .WIDTH(32),
      .DEPTH(24),
      .FORCE_MACRO(1'b0)
  ) u_ram_1rw_flop (
      .clk    (ram_clk),
      .en_i   (ram_1rw_flop_en_i),
      .we_i   (ram_1rw_flop_we_i),
      .addr_i (ram_1rw_flop_addr_i),
      .wdata_i(ram_1rw_flop_wdata_i),
      .rdata_o(ram_1rw_flop_rdata_o)
  );

  ogv_ram_1rw #(
      .WIDTH(40),
      .DEPTH(100),
      .FORCE_MACRO(1'b1)
  ) u_ram_1rw_macro (
      .clk    (ram_clk),
      .en_i   (ram_1rw_macro_en_i),
      .we_i   (ram_1rw_macro_we_i),
      .addr_i (ram_1rw_macro_addr_i),
      .wdata_i(ram_1rw_macro_wdata_i),
      .rdata_o(ram_1rw_macro_rdata_o)
  );

  ogv_ram_1rw #(
      .WIDTH(256),
      .DEPTH(128),
      .FORCE_MACRO(1'b0)
  ) u_ram_1rw_big (
      .clk    (ram_clk),
      .en_i   (ram_1rw_big_en_i),
      .we_i   (ram_1rw_big_we_i),
      .addr_i (ram_1rw_big_addr_i),
      .wdata_i(ram_1rw_big_wdata_i),
      .rdata_o(ram_1rw_big_rdata_o)
  );

  ogv_ram_1wnr #(
      .WIDTH(72),
      .DEPTH(32),
      .NREAD(4),
      .FORCE_MACRO(1'b0)
  ) u_ram_1wnr_flop (
      .clk    (ram_clk),
      .we_i   (ram_1wnr_flop_we_i),
      .waddr_i(ram_1wnr_flop_waddr_i),
      .wdata_i(ram_1wnr_flop_wdata_i),
      .re_i   (ram_1wnr_flop_re_i),
      .raddr_i(ram_1wnr_flop_raddr_i),
      .rdata_o(ram_1wnr_flop_rdata_o)
  );

  ogv_ram_1wnr #(
      .WIDTH(72),
      .DEPTH(32),
      .NREAD(4),
      .FORCE_MACRO(1'b1)
  ) u_ram_1wnr_macro (
      .clk    (ram_clk),
      .we_i   (ram_1wnr_macro_we_i),
      .waddr_i(ram_1wnr_macro_waddr_i),
      .wdata_i(ram_1wnr_macro_wdata_i),
      .re_i   (ram_1wnr_macro_re_i),
      .raddr_i(ram_1wnr_macro_raddr_i),
      .rdata_o(ram_1wnr_macro_rdata_o)
  );

  ogv_ram_1wnr #(
      .WIDTH(64),
      .DEPTH(200),
      .NREAD(2),
      .FORCE_MACRO(1'b0)
  ) u_ram_1wnr_rows (
      .clk    (ram_clk),
      .we_i   (ram_1wnr_rows_we_i),
      .waddr_i(ram_1wnr_rows_waddr_i),
      .wdata_i(ram_1wnr_rows_wdata_i),
      .re_i   (ram_1wnr_rows_re_i),
      .raddr_i(ram_1wnr_rows_raddr_i),
      .rdata_o(ram_1wnr_rows_rdata_o)
  );

  ogv_credit #(
      .MAX (6),
      .INIT(6)
  ) u_credit_m6 (
      .clk    (credit_clk),
      .rst_ni (credit_rst_ni),
      .take_i (credit_m6_take_i),
      .give_i (credit_m6_give_i),
      .avail_o(credit_m6_avail_o),
      .count_o(credit_m6_count_o)
  );

  ogv_credit #(
      .MAX (8),
      .INIT(0)
  ) u_credit_m8_i0 (
      .clk    (credit_clk),
      .rst_ni (credit_rst_ni),
      .take_i (credit_m8_i0_take_i),
      .give_i (credit_m8_i0_give_i),
      .avail_o(credit_m8_i0_avail_o),
      .count_o(credit_m8_i0_count_o)
  );

endmodule
