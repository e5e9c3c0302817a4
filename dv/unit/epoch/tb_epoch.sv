// Epoch manager bench, large build

module tb_epoch;

  tb_epoch_bench #(.CFG(gx_pkg::GX_CFG_LARGE)) bench ();

endmodule
