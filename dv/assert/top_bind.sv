// top_bind: binds the protocol checkers to the ports of ogv_top.
// Function : ogv_axis_chk on s_cmd and m_rsp (TLAST on every response beat),
//            ogv_axi4_chk on m_axi with the configuration's limits,
//            ogv_axil_chk on s_axil in the register clock domain;
//            ogv_assert_ctl holds every assertion of the simulation off
//            until the first reset. The checkers take the synchronized
//            resets of ogv_top (rst_n, prst_n), as the design's flops do.
// Latency  : none.
// Handshake: none (observation only).
bind ogv_top ogv_assert_ctl u_assert_ctl (
    .clk   (clk),
    .rst_ni(rst_n)
);

bind ogv_top ogv_axis_chk #(
    .DATA_W         (64),
    .LAST_EVERY_BEAT(1'b0)
) u_chk_s_cmd (
    .clk   (clk),
    .rst_ni(rst_n),
    .tvalid(s_cmd_tvalid),
    .tready(s_cmd_tready),
    .tdata (s_cmd_tdata),
    .tlast (s_cmd_tlast)
);

bind ogv_top ogv_axis_chk #(
    .DATA_W         (128),
    .LAST_EVERY_BEAT(1'b1)
) u_chk_m_rsp (
    .clk   (clk),
    .rst_ni(rst_n),
    .tvalid(m_rsp_tvalid),
    .tready(m_rsp_tready),
    .tdata (m_rsp_tdata),
    .tlast (m_rsp_tlast)
);

// The checker's channel ports have the names of ogv_top's m_axi_* ports.
bind ogv_top ogv_axi4_chk #(
    .CONFIG(CONFIG)
) u_chk_m_axi (
    .clk   (clk),
    .rst_ni(rst_n),
    .*
);

bind ogv_top ogv_axil_chk u_chk_s_axil (
    .pclk   (pclk),
    .prst_ni(prst_n),
    .awaddr (s_axil_awaddr),
    .awprot (s_axil_awprot),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .wdata  (s_axil_wdata),
    .wstrb  (s_axil_wstrb),
    .wvalid (s_axil_wvalid),
    .wready (s_axil_wready),
    .bresp  (s_axil_bresp),
    .bvalid (s_axil_bvalid),
    .bready (s_axil_bready),
    .araddr (s_axil_araddr),
    .arprot (s_axil_arprot),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .rdata  (s_axil_rdata),
    .rresp  (s_axil_rresp),
    .rvalid (s_axil_rvalid),
    .rready (s_axil_rready)
);
