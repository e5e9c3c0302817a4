// Hot-page tracker bench, large build

module tb_tracker;

  tb_tracker_bench #(.CFG(gx_pkg::GX_CFG_LARGE)) bench ();

endmodule
