// Response bound bound into the front-end testbench

bind tb_frontend_env gx_frontend_props #(
    .CFG(CFG),
    .ROUTE_WAIT(2),
    .ANSWER_WAIT(2),
    .CREDIT_WAIT(2),
    .RESPONSE_BOUND(15),
    .TAGS_CHECKED(2)
) u_frontend_props (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req(req),
    .req_credit(req_credit),
    .flush_req(flush_req),
    .flush_done(flush_done),
    .rsp_valid(rsp_valid),
    .rsp(rsp),
    .rsp_credit(rsp_credit),
    .dreq_valid(dreq_valid),
    .dreq_ready(dreq_ready),
    .dreq(dreq),
    .cpl_valid(cpl_valid),
    .cpl_ready(cpl_ready),
    .cpl(cpl),
    .terr_valid(terr_valid),
    .terr_ready(terr_ready),
    .terr(terr)
);
