// Cold scanner bench, large build

module tb_scanner;

  tb_scanner_bench #(.CFG(gx_pkg::GX_CFG_LARGE)) bench ();

endmodule
