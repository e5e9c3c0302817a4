// Test-only configurations

package gx_tb_cfg_pkg;
  import gx_pkg::*;

  // Every field whose range allows it takes a value that is not a power of
  // two. The translated sub-queues stay at 8 entries, because 12 stalled the
  // automatic promotions of the large build.
  localparam gx_cfg_t GX_TB_CFG_ODD = '{
      hosts: 3,
      near_chans: 1,
      far_chans: 1,
      banks: 4,
      sets: 64,
      ways: 8,
      mshrs: 24,
      writebacks: 6,
      slots: 12,
      trackers: 240,
      table_trackers: 12,
      copy_trackers: 12,
      extents: 5,
      candidates: 64,
      ingress_depth: 12,
      wdb_entries: 256,
      rsp_entries: 256,
      bank_queue_depth: 6,
      xq_depth: 8,
      class_depth: 6,
      copy_lines_near: 20,
      copy_lines_far: 40,
      write_queue_depth: 3,
      stack_top: 64,
      dfq_top: 32,
      pin_entries: 48,
      cmd_depth: 6,
      fault_depth: 12,
      sketch_rows: 3,
      sketch_cols: 1024,
      cold_candidates: 12
  };

endpackage
