bind jm_mxu_top jm_abort_chk u_abort_chk (
    .clk          (clk),
    .rst_n        (rst_sync_n),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .regs_abort   (regs_cmd_ctrl.abort),
    .aborting     (cmd_regs_status.aborting),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready)
);
