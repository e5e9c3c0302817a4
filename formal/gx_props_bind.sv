// Proof properties bound into the design for simulation

bind gx_chan_select gx_wdrr_props #(
    .HOSTS(CFG.hosts),
    .WEIGHT_W(GX_WEIGHT_W)
) u_wdrr_props (
    .clk(clk),
    .rst_n(rst_n),
    .eligible(host_eligible),
    .weight(weight),
    .load(load),
    .costly(host_costly),
    .charge(charge),
    .grant_valid(grant_valid),
    .grant_host(grant_host),
    .turn(u_wdrr.turn),
    .next_host(u_wdrr.next_host),
    .credit_nonnegative(u_wdrr.at_least_zero),
    .burst(rate_burst),
    .share('0)
);

bind gx_chan gx_reuse_props #(
    .CFG (CFG),
    .NEAR(NEAR),
    .CHAN(CHAN)
) u_reuse_props (
    .clk(clk),
    .rst_n(rst_n),
    .regs(regs),
    .xq_valid(xq_valid),
    .xq(xq),
    .read_issue(read_issue),
    .write_done(write_done),
    .write_drop(write_drop),
    .read_tracker(read_tracker),
    .write_tracker(write_tracker),
    .read_caddr(read_entry.caddr),
    .write_caddr(write_entry.caddr),
    .r_done(r_host),
    .r_id(r_id),
    .b_done(b_host),
    .b_id(b_id),
    .slot_view(slot_view)
);

bind gx_top gx_port_props #(
    .HOSTS(CFG.hosts),
    .BANKS(CFG.banks)
) u_port_props (
    .clk(clk),
    .rst_n(rst_n),
    .host_req_valid(host_req_valid),
    .host_req(host_req),
    .host_req_credit(host_req_credit),
    .host_rsp_valid(host_rsp_valid),
    .host_rsp(host_rsp),
    .host_rsp_credit(host_rsp_credit),
    .flush_req(flush_req),
    .flush_done(flush_done),
    .dreq_valid(dreq_valid),
    .dreq_ready(dreq_ready),
    .dreq(dreq),
    .mdone_valid(mdone_valid),
    .mdone(mdone)
);
