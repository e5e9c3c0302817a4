// Configuration checks

module gx_cfg_check
  import gx_pkg::*;
  import gx_remap_pkg::GX_MSHR_W;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) ();

  function automatic bit power_of_two(int unsigned value);
    return value != 0 && (value & (value - 1)) == 0;
  endfunction

  function automatic bit in_range(int unsigned value, int unsigned low, int unsigned high);
    return value >= low && value <= high;
  endfunction

  // Ports and channels
  if (!in_range(CFG.hosts, 2, GX_MAX_HOSTS)) begin : g_hosts
    $fatal(1, "gx_cfg_check: hosts is %0d, must be 2 to %0d", CFG.hosts, GX_MAX_HOSTS);
  end
  // Frames interleave over one or two channels of a tier
  if (!in_range(CFG.near_chans, 1, 2)) begin : g_near_chans
    $fatal(1, "gx_cfg_check: near_chans is %0d, must be 1 or 2", CFG.near_chans);
  end
  if (!in_range(CFG.far_chans, 1, 2)) begin : g_far_chans
    $fatal(1, "gx_cfg_check: far_chans is %0d, must be 1 or 2", CFG.far_chans);
  end
  if (!in_range(CFG.extents, 1, GX_MAX_EXTENTS)) begin : g_extents
    $fatal(1, "gx_cfg_check: extents is %0d, must be 1 to %0d", CFG.extents, GX_MAX_EXTENTS);
  end

  // Host port buffers
  if (!in_range(CFG.ingress_depth, 2, 16)) begin : g_ingress_depth
    $fatal(1, "gx_cfg_check: ingress_depth is %0d, must be 2 to 16", CFG.ingress_depth);
  end
  if (!in_range(CFG.wdb_entries, 2, GX_TAGS)) begin : g_wdb_entries
    $fatal(1, "gx_cfg_check: wdb_entries is %0d, must be 2 to %0d", CFG.wdb_entries, GX_TAGS);
  end
  // A free-list write buffer holds a row for every queued write on top of the limit
  if (CFG.wdb_entries < GX_TAGS && CFG.wdb_entries + CFG.ingress_depth > (1 << GX_WDB_W))
  begin : g_wdb_rows
    $fatal(
        1,
        "gx_cfg_check: wdb_entries plus ingress_depth is %0d, must be at most %0d",
        CFG.wdb_entries + CFG.ingress_depth,
        1 << GX_WDB_W
    );
  end
  if (!in_range(CFG.rsp_entries, 4, GX_TAGS)) begin : g_rsp_entries
    $fatal(1, "gx_cfg_check: rsp_entries is %0d, must be 4 to %0d", CFG.rsp_entries, GX_TAGS);
  end

  // Remap bank
  if (CFG.banks != 1 && CFG.banks != 4) begin : g_banks
    $fatal(1, "gx_cfg_check: banks is %0d, must be 1 or 4", CFG.banks);
  end
  if (!power_of_two(CFG.sets) || !in_range(CFG.sets, 2, 256)) begin : g_sets
    $fatal(1, "gx_cfg_check: sets is %0d, must be a power of two from 2 to 256", CFG.sets);
  end
  if (!power_of_two(CFG.ways) || !in_range(CFG.ways, 2, 8)) begin : g_ways
    $fatal(1, "gx_cfg_check: ways is %0d, must be a power of two from 2 to 8", CFG.ways);
  end
  if (!in_range(CFG.mshrs, 2, 1 << GX_MSHR_W)) begin : g_mshrs
    $fatal(1, "gx_cfg_check: mshrs is %0d, must be 2 to %0d", CFG.mshrs, 1 << GX_MSHR_W);
  end
  if (!in_range(CFG.writebacks, 2, 8)) begin : g_writebacks
    $fatal(1, "gx_cfg_check: writebacks is %0d, must be 2 to 8", CFG.writebacks);
  end
  if (!in_range(CFG.bank_queue_depth, 2, 8)) begin : g_bank_queue_depth
    $fatal(1, "gx_cfg_check: bank_queue_depth is %0d, must be 2 to 8", CFG.bank_queue_depth);
  end
  if (!in_range(CFG.write_queue_depth, 2, 4)) begin : g_write_queue_depth
    $fatal(1, "gx_cfg_check: write_queue_depth is %0d, must be 2 to 4", CFG.write_queue_depth);
  end

  // Channels
  // The tracker index is the AXI ID
  if (!in_range(CFG.trackers, 8, 1 << GX_AXI_ID_W)) begin : g_trackers
    $fatal(1, "gx_cfg_check: trackers is %0d, must be 8 to %0d", CFG.trackers, 1 << GX_AXI_ID_W);
  end
  if (!in_range(CFG.table_trackers, 2, 16)) begin : g_table_trackers
    $fatal(1, "gx_cfg_check: table_trackers is %0d, must be 2 to 16", CFG.table_trackers);
  end
  if (!in_range(CFG.copy_trackers, 2, 16)) begin : g_copy_trackers
    $fatal(1, "gx_cfg_check: copy_trackers is %0d, must be 2 to 16", CFG.copy_trackers);
  end
  if (CFG.table_trackers + CFG.copy_trackers + 2 > CFG.trackers) begin : g_host_trackers
    $fatal(1, "gx_cfg_check: table_trackers and copy_trackers leave fewer than 2 trackers");
  end
  if (!in_range(CFG.xq_depth, 2, 14)) begin : g_xq_depth
    $fatal(1, "gx_cfg_check: xq_depth is %0d, must be 2 to 14", CFG.xq_depth);
  end
  if (!in_range(CFG.class_depth, 2, 6)) begin : g_class_depth
    $fatal(1, "gx_cfg_check: class_depth is %0d, must be 2 to 6", CFG.class_depth);
  end

  // Migration
  if (!in_range(CFG.slots, 2, GX_MAX_SLOTS)) begin : g_slots
    $fatal(1, "gx_cfg_check: slots is %0d, must be 2 to %0d", CFG.slots, GX_MAX_SLOTS);
  end
  if (!in_range(
          CFG.copy_lines_near, 2, 64
      ) || CFG.copy_lines_near % 2 != 0) begin : g_copy_lines_near
    $fatal(
        1, "gx_cfg_check: copy_lines_near is %0d, must be even and 2 to 64", CFG.copy_lines_near
    );
  end
  if (!in_range(
          CFG.copy_lines_far, 2, 128
      ) || CFG.copy_lines_far % 2 != 0) begin : g_copy_lines_far
    $fatal(
        1, "gx_cfg_check: copy_lines_far is %0d, must be even and 2 to 128", CFG.copy_lines_far
    );
  end

  // Free frames
  // Both lists must spill whole lines of 16 frames to near memory. A smaller
  // stack never reaches its spill mark of two and a half lines below the room
  // kept for the migration slots, and a smaller queue cannot take two lines
  // back at its head, so neither would spill.
  if (CFG.stack_top != 64) begin : g_stack_top
    $fatal(1, "gx_cfg_check: stack_top is %0d, must be 64", CFG.stack_top);
  end
  if (CFG.dfq_top != 32) begin : g_dfq_top
    $fatal(1, "gx_cfg_check: dfq_top is %0d, must be 32", CFG.dfq_top);
  end

  // Hot and cold tracking
  // The hot table sorts in a power-of-two tree and reads its entries by a 6-bit index
  if (!power_of_two(CFG.candidates) || !in_range(CFG.candidates, 2, 64)) begin : g_candidates
    $fatal(
        1, "gx_cfg_check: candidates is %0d, must be a power of two from 2 to 64", CFG.candidates
    );
  end
  if (!in_range(CFG.sketch_rows, 1, 4)) begin : g_sketch_rows
    $fatal(1, "gx_cfg_check: sketch_rows is %0d, must be 1 to 4", CFG.sketch_rows);
  end
  if (!power_of_two(CFG.sketch_cols) || !in_range(CFG.sketch_cols, 4, 1024)) begin : g_sketch_cols
    $fatal(
        1,
        "gx_cfg_check: sketch_cols is %0d, must be a power of two from 4 to 1024",
        CFG.sketch_cols
    );
  end
  if (!in_range(CFG.cold_candidates, 2, 16)) begin : g_cold_candidates
    $fatal(1, "gx_cfg_check: cold_candidates is %0d, must be 2 to 16", CFG.cold_candidates);
  end
  if (!in_range(CFG.pin_entries, 2, 64)) begin : g_pin_entries
    $fatal(1, "gx_cfg_check: pin_entries is %0d, must be 2 to 64", CFG.pin_entries);
  end

  // Control and status
  // Both queues report their fill in 8-bit fields of QUEUE_STATUS
  if (!in_range(CFG.cmd_depth, 2, 255)) begin : g_cmd_depth
    $fatal(1, "gx_cfg_check: cmd_depth is %0d, must be 2 to 255", CFG.cmd_depth);
  end
  if (!in_range(CFG.fault_depth, 2, 255)) begin : g_fault_depth
    $fatal(1, "gx_cfg_check: fault_depth is %0d, must be 2 to 255", CFG.fault_depth);
  end

endmodule
