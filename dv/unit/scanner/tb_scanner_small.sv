// Cold scanner bench, small build

module tb_scanner_small;

  tb_scanner_bench #(.CFG(gx_pkg::GX_CFG_SMALL)) bench ();

endmodule
