// Copy state checks bound into every migration slot

bind gx_migrate_slot gx_migrate_props u_migrate_props (
    .clk(clk),
    .rst_n(rst_n),
    .state(state),
    .active(active),
    .aborted(aborted),
    .copying(copying),
    .copied(copied),
    .next_line(next_line),
    .unreserved(unreserved),
    .credit(credit),
    .tokens_out(tokens_out),
    .writes_out(writes_out)
);
