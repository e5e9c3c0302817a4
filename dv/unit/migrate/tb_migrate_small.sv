// Migration engine bench, small build

module tb_migrate_small;

  tb_migrate_bench #(.CFG(gx_pkg::GX_CFG_SMALL)) bench ();

endmodule
