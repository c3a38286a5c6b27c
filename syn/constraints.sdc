# Timing constraints of ogv_top for the ASAP7 reference flow (units: ps).
# Core clock 400 MHz, register clock 100 MHz.
set clk_period  2500
set pclk_period 10000

create_clock -name clk  -period $clk_period  [get_ports clk]
create_clock -name pclk -period $pclk_period [get_ports pclk]

# The two clocks are unrelated. Every crossing goes through the common
# synchronizer cells (two-flop level and pulse synchronizers, and the
# request/acknowledge handshake whose data is held stable while the request
# crosses), so no path between the domains is timed.
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]

# I/O delays: the SoC side is assumed to consume or produce 20% of a period
# outside the block on every port of each domain.
set clk_io  [expr {0.2 * $clk_period}]
set pclk_io [expr {0.2 * $pclk_period}]
set pclk_ports [get_ports -quiet {s_axil_*}]
set clk_in  [get_ports -quiet {s_cmd_* m_rsp_tready m_axi_awready m_axi_wready m_axi_b* \
                               m_axi_arready m_axi_r* rst_ni test_en_i}]
set clk_out [get_ports -quiet {s_cmd_tready m_rsp_tvalid m_rsp_tdata* m_rsp_tlast \
                               m_axi_aw* m_axi_w* m_axi_bready m_axi_ar* m_axi_rready \
                               irq_fault_o irq_done_o fault_level_o*}]
set_input_delay  $clk_io -clock clk $clk_in
set_output_delay $clk_io -clock clk $clk_out
set_input_delay  $pclk_io -clock pclk [get_ports -quiet {s_axil_aw* s_axil_w* s_axil_bready \
                                                          s_axil_ar* s_axil_rready prst_ni}]
set_output_delay $pclk_io -clock pclk [get_ports -quiet {s_axil_awready s_axil_wready \
                                                           s_axil_b* s_axil_arready s_axil_r*}]
