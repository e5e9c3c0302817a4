// Migration engine bench, large build

module tb_migrate;

  tb_migrate_bench #(.CFG(gx_pkg::GX_CFG_LARGE)) bench ();

endmodule
