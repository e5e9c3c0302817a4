// Hot-page tracker bench, small build

module tb_tracker_small;

  tb_tracker_bench #(.CFG(gx_pkg::GX_CFG_SMALL)) bench ();

endmodule
