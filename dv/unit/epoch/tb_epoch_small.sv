// Epoch manager bench, small build

module tb_epoch_small;

  tb_epoch_bench #(.CFG(gx_pkg::GX_CFG_SMALL)) bench ();

endmodule
