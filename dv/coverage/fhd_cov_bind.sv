// Cover point monitors bound into the design

bind fhd_top fhd_cov_ports u_cov_ports (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_cmd_tvalid  (s_cmd_tvalid),
    .s_cmd_tready  (s_cmd_tready),
    .s_cmd_tdata   (s_cmd_tdata),
    .s_cmd_tlast   (s_cmd_tlast),
    .m_cpl_tvalid  (m_cpl_tvalid),
    .m_cpl_tready  (m_cpl_tready),
    .m_cpl_tdata   (m_cpl_tdata),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata)
);

bind fhd_alloc fhd_cov_alloc u_cov_alloc (
    .clk         (clk),
    .rst_n       (rst_n),
    .req         (link.req),
    .op          (link.op),
    .pool        (link.pool),
    .size_class  (link.size_class),
    .ack         (link.ack),
    .granted     (link.granted),
    .from_reserve(link.from_reserve)
);

bind fhd_bank fhd_cov_bank u_cov_bank (
    .clk  (clk),
    .rst_n(rst_n),
    .sweep(slot.sweep),
    .req  (port.req),
    .ack  (port.ack)
);
