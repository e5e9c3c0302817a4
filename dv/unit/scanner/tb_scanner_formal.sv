// Cold scanner bench, proof build sizes

module tb_scanner_formal;

  tb_scanner_bench #(.CFG(gx_pkg::GX_CFG_FORMAL)) bench ();

endmodule
