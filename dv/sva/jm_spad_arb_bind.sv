bind jm_spad_arb jm_spad_arb_chk u_spad_arb_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .port_arb_request(port_arb_request),
    .port_arb_urgent (port_arb_urgent),
    .port_arb_partial(port_arb_partial),
    .arb_port_grant  (arb_port_grant),
    .busy            (busy_q)
);
