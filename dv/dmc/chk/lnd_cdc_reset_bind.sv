// Crossing reset handshake checker bind

bind lnd_cdc_reset lnd_cdc_reset_chk u_lnd_cdc_reset_chk (
    .lead_clk         (lead_clk),
    .lead_rst_n       (lead_rst_n),
    .lead_xing_rst_n  (lead_xing_rst_n),
    .lead_open        (lead_open),
    .follow_clk       (follow_clk),
    .follow_rst_n     (follow_rst_n),
    .follow_xing_rst_n(follow_xing_rst_n),
    .follow_open      (follow_open)
);
