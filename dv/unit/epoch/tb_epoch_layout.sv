// Epoch manager bench, layout build

module tb_epoch_layout;

  tb_epoch_bench #(.CFG(gx_pkg::GX_CFG_LAYOUT)) bench ();

endmodule
