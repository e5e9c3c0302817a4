// Proof harness of copied lines in the migration engine

module gx_migrate_formal
  import gx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free inputs
    input logic [1:0] translate_pick,
    input logic       host_write,
    input logic [7:0] write_value,
    input logic       bank_ready,
    input logic       read_answer,
    input logic [7:0] other_value,
    input logic       write_accept,
    input logic       write_answer,
    input logic       held_issue,
    input logic [2:0] source_pick,
    input logic [1:0] target_pick,
    input logic [5:0] line_pick
);

  localparam gx_cfg_t CFG = GX_CFG_FORMAL;
  localparam int unsigned CHANS = CFG.near_chans + CFG.far_chans;
  localparam int unsigned NEAR_CHAN = 0;
  localparam int unsigned FAR_CHAN = 1;
  localparam int unsigned HELD_W = 3;

  // What the translation stage takes in a cycle
  localparam logic [1:0] PICK_HOST = 2'd0;
  localparam logic [1:0] PICK_INSTALL = 2'd1;
  localparam logic [1:0] PICK_TOKEN = 2'd2;
  localparam logic [1:0] PICK_COMMIT = 2'd3;

  logic started = 1'b0;
  gx_regs_t regs;
  logic [GX_FRAME_W-1:0] source_frame;
  logic [GX_FRAME_W-1:0] target_frame;
  logic [GX_LINE_W-1:0] watched;
  logic [GX_CADDR_W-1:0] watched_caddr;

  // Unit ports
  logic mreq_valid;
  logic mreq_ready;
  gx_mreq_t mreq;
  logic mdone_valid;
  gx_mdone_t mdone;
  logic mop_valid;
  gx_mop_t mop;
  logic [CFG.hosts-1:0] mop_ready;
  logic mev_valid;
  gx_mev_t mev;
  gx_slot_view_t [CFG.slots-1:0] slot_view;
  logic [CHANS-1:0] creq_valid;
  logic [CHANS-1:0] creq_ready;
  gx_creq_t [CHANS-1:0] creq;
  logic [CHANS-1:0] cres_valid;
  gx_cres_t [CHANS-1:0] cres;
  logic [CHANS-1:0] held_done_valid;
  logic [CHANS-1:0][GX_SLOT_W-1:0] held_done_slot;
  logic [1:0] frame_pop_valid;
  logic [1:0] frame_pop_ready;
  logic [1:0][GX_FRAME_W-1:0] frame_pop;
  logic frame_return_valid;
  gx_frame_t frame_return;
  logic dfree_valid;
  gx_frame_t dfree;
  logic fault_valid;
  gx_fault_t fault;

  // Bank, channel and memory model of the watched line
  logic requested;
  logic frame_given;
  logic install_pending;
  logic commit_pending;
  logic token_pending;
  logic [GX_LINE_W-1:0] token_line;
  logic read_pending;
  logic [GX_LINE_W-1:0] read_line;
  logic [7:0] read_value;
  logic write_pending;
  logic [GX_LINE_W-1:0] write_line;
  logic [7:0] source_value;
  logic [7:0] target_value;
  logic queued_valid;
  logic [7:0] queued_value;
  logic [HELD_W-1:0] held_count;
  logic [7:0] last_value;
  logic active;
  logic copying;
  logic copied;
  logic translate_host;
  logic translate_token;
  logic land_held;
  logic write_fire;
  logic held_before_copy;
  logic committed;

  // Start in reset, once
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk) started ? rst_n : !rst_n);

  // Pick the frames and the watched line, once
  assign source_frame = GX_FRAME_W'(source_pick);
  assign target_frame = GX_FRAME_W'(target_pick);
  assign watched = line_pick;

  m_picks_held :
  assume property (@(posedge clk) !started || {source_pick, target_pick, line_pick} == $past(
      {source_pick, target_pick, line_pick}
  ));

  always_comb begin
    regs = '0;
    regs.near_base = GX_CPAGE_W'(16);
    regs.far_base = GX_CPAGE_W'(32);
  end

  assign watched_caddr = {GX_CPAGE_W'(16) + GX_CPAGE_W'(target_frame), watched};

  // Promote pool page 0 of host 0 to the near tier, once
  always_comb begin
    mreq = '0;
    mreq.reason = GX_MREQ_PIN;
    mreq.page = '0;
    mreq.dst_tier = GX_TIER_NEAR;
  end

  assign mreq_valid = !requested;
  assign frame_pop_valid = {1'b0, !frame_given};
  assign frame_pop = {GX_FRAME_W'(0), target_frame};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requested   <= 1'b0;
      frame_given <= 1'b0;
    end else begin
      if (mreq_valid && mreq_ready) begin
        requested <= 1'b1;
      end
      if (frame_pop_ready[GX_TIER_NEAR]) begin
        frame_given <= 1'b1;
      end
    end
  end

  // Read the slot view of the watched line
  assign active = slot_view[0].active;
  assign copying = slot_view[0].copying[watched];
  assign copied = slot_view[0].copied[watched];

  // Translation stage, one operation a cycle
  // Writes are routed by the registered slot view: to the source alone while
  // the line is not copied, held for both frames while it is copied, and
  // mirrored once it is. A token samples the source after every earlier
  // write, because it queues behind them.
  // The bank holds one token and the far channel one copy read at a time.
  assign mop_ready = {CFG.hosts{bank_ready && !token_pending}};
  assign translate_host = translate_pick == PICK_HOST && host_write;
  assign translate_token = translate_pick == PICK_TOKEN && token_pending && !read_pending;

  always_comb begin
    mev_valid = 1'b0;
    mev = '0;
    mev.slot = '0;
    case (translate_pick)
      PICK_INSTALL: begin
        mev_valid = install_pending;
        mev.kind = GX_MEV_INSTALLED;
        mev.entry.tier = GX_TIER_FAR;
        mev.entry.frame = source_frame;
        mev.entry.migrating = 1'b1;
      end
      PICK_TOKEN: begin
        mev_valid = translate_token;
        mev.kind  = GX_MEV_TOKEN;
        mev.line  = token_line;
      end
      PICK_COMMIT: begin
        mev_valid = commit_pending;
        mev.kind  = GX_MEV_COMMITTED;
      end
      default: begin
        mev_valid = translate_host && active && copying;
        mev.kind  = GX_MEV_HELD;
      end
    endcase
  end

  // Hold one write of the line at a time, so each pair of held halves is
  // reported done before the next is held
  m_held_room :
  assume property (@(posedge clk) disable iff (!rst_n)
      !(translate_host && active && copying) || held_count == '0);

  // Answer copy reads on the far channel and copy writes on the near one
  // Held halves issue only once their line is copied, in order.
  assign land_held  = held_issue && queued_valid && copied;
  assign write_fire = creq_valid[NEAR_CHAN] && creq_ready[NEAR_CHAN];

  always_comb begin
    creq_ready = '0;
    creq_ready[NEAR_CHAN] = write_accept && !write_pending;
    cres_valid = '0;
    cres = '0;
    cres_valid[FAR_CHAN] = read_answer && read_pending;
    cres[FAR_CHAN].kind = GX_CLS_COPY_READ;
    cres[FAR_CHAN].unit = GX_SRC_MIGRATE;
    cres[FAR_CHAN].source = {GX_SLOT_W'(0), read_line};
    cres[FAR_CHAN].status = GX_CRES_OKAY;
    cres[FAR_CHAN].data = GX_DATA_W'(read_value);
    cres_valid[NEAR_CHAN] = write_answer && write_pending;
    cres[NEAR_CHAN].kind = GX_CLS_COPY_WRITE;
    cres[NEAR_CHAN].unit = GX_SRC_MIGRATE;
    cres[NEAR_CHAN].source = {GX_SLOT_W'(0), write_line};
    cres[NEAR_CHAN].status = GX_CRES_OKAY;
    held_done_valid = land_held ? {CHANS{held_count != '0}} : '0;
    held_done_slot = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      install_pending <= 1'b0;
      commit_pending <= 1'b0;
      token_pending <= 1'b0;
      token_line <= '0;
      read_pending <= 1'b0;
      read_line <= '0;
      read_value <= '0;
      write_pending <= 1'b0;
      write_line <= '0;
      source_value <= '0;
      target_value <= '0;
      queued_valid <= 1'b0;
      queued_value <= '0;
      held_count <= '0;
      last_value <= '0;
      held_before_copy <= 1'b0;
    end else begin
      if (mop_valid && mop.kind == GX_MOP_INSTALL) begin
        install_pending <= 1'b1;
      end else if (mev_valid && mev.kind == GX_MEV_INSTALLED) begin
        install_pending <= 1'b0;
      end
      if (mop_valid && mop.kind == GX_MOP_COMMIT) begin
        commit_pending <= 1'b1;
      end else if (mev_valid && mev.kind == GX_MEV_COMMITTED) begin
        commit_pending <= 1'b0;
      end

      if (mop_valid && mop.kind == GX_MOP_TOKEN) begin
        token_pending <= 1'b1;
        token_line <= mop.line;
      end else if (translate_token) begin
        token_pending <= 1'b0;
      end

      if (translate_token) begin
        read_pending <= 1'b1;
        read_line <= token_line;
        read_value <= (token_line == watched) ? source_value : other_value;
      end else if (cres_valid[FAR_CHAN]) begin
        read_pending <= 1'b0;
      end

      if (write_fire) begin
        write_pending <= 1'b1;
        write_line <= creq[NEAR_CHAN].source[GX_LINE_W-1:0];
      end else if (cres_valid[NEAR_CHAN]) begin
        write_pending <= 1'b0;
      end

      // Land the copy, then the queued halves
      if (write_fire && creq[NEAR_CHAN].caddr == watched_caddr) begin
        target_value <= creq[NEAR_CHAN].data[7:0];
      end else if (land_held) begin
        target_value <= queued_value;
      end
      if (land_held) begin
        queued_valid <= 1'b0;
        held_count   <= '0;
      end

      // Send the write to the source, hold it, queue it behind held halves or
      // mirror it
      // A mirrored write in the cycle the held halves land goes straight to
      // the destination, after them.
      if (translate_host) begin
        last_value <= write_value;
        if (!active || (!copying && !copied)) begin
          source_value <= write_value;
        end else if (copying || (queued_valid && !land_held)) begin
          queued_valid <= 1'b1;
          queued_value <= write_value;
          if (copying) begin
            held_count <= held_count + HELD_W'(1);
            held_before_copy <= 1'b1;
          end
        end else begin
          target_value <= write_value;
        end
      end
    end
  end

  // Note the commit, after which the slot only drains
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed <= 1'b0;
    end else if (mev_valid && mev.kind == GX_MEV_COMMITTED) begin
      committed <= 1'b1;
    end
  end

  gx_migrate #(
      .CFG(CFG)
  ) u_migrate (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .fatal(1'b0),
      .mreq_valid(mreq_valid),
      .mreq_ready(mreq_ready),
      .mreq(mreq),
      .mdone_valid(mdone_valid),
      .mdone(mdone),
      .mop_valid(mop_valid),
      .mop(mop),
      .mop_ready(mop_ready),
      .mev_valid(mev_valid),
      .mev(mev),
      .slot_view(slot_view),
      .creq_valid(creq_valid),
      .creq_ready(creq_ready),
      .creq(creq),
      .cres_valid(cres_valid),
      .cres(cres),
      .held_done_valid(held_done_valid),
      .held_done_slot(held_done_slot),
      .frame_pop_valid(frame_pop_valid),
      .frame_pop_ready(frame_pop_ready),
      .frame_pop(frame_pop),
      .frame_return_valid(frame_return_valid),
      .frame_return(frame_return),
      .dfree_valid(dfree_valid),
      .dfree(dfree),
      .fault_valid(fault_valid),
      .fault(fault)
  );

  // Slot states, as gx_migrate_slot encodes them
  localparam logic [2:0] SLOT_FREE = 3'd0;
  localparam logic [2:0] SLOT_FRAME = 3'd1;
  localparam logic [2:0] SLOT_INSTALL = 3'd2;
  localparam logic [2:0] SLOT_COPY = 3'd3;
  localparam logic [2:0] SLOT_COMMIT = 3'd4;
  localparam logic [2:0] SLOT_DRAIN = 3'd6;
  localparam int unsigned LINES = GX_LINES_PER_PAGE;
  localparam int unsigned PLACES = 8;
  localparam int unsigned BUFFER_LINES = CFG.copy_lines_far;

  // Copy state of the migrating slot
  gx_migrate_props u_slot_props (
      .clk(clk),
      .rst_n(rst_n),
      .state(3'(u_migrate.g_slot[0].u_slot.state)),
      .active(u_migrate.g_slot[0].u_slot.active),
      .aborted(u_migrate.g_slot[0].u_slot.aborted),
      .copying(u_migrate.g_slot[0].u_slot.copying),
      .copied(u_migrate.g_slot[0].u_slot.copied),
      .next_line(u_migrate.g_slot[0].u_slot.next_line),
      .unreserved(u_migrate.g_slot[0].u_slot.unreserved),
      .credit(u_migrate.g_slot[0].u_slot.credit),
      .tokens_out(u_migrate.g_slot[0].u_slot.tokens_out),
      .writes_out(u_migrate.g_slot[0].u_slot.writes_out)
  );

  // Invariants for the induction
  // Each is asserted, so the proof checks it as well as using it.
  logic [2:0] state;
  logic [LINES-1:0] all_copying;
  logic [LINES-1:0] all_copied;
  logic [GX_LINE_W:0] next_line;
  logic [LINES-1:0] issued;
  logic [LINES-1:0] token_mask;
  logic [PLACES-1:0] place_valid;
  logic [PLACES-1:0][GX_LINE_W-1:0] place_line;
  logic [PLACES-1:0][7:0] place_value;
  logic [GX_LINE_W:0] place_count;
  logic places_distinct;
  logic places_copying;
  logic watched_data;
  logic [3:0] buffer_count;
  logic [GX_CPAGE_W-1:0] target_page;
  logic outputs_addressed;
  logic [1:0] stage_addressed;

  assign state = 3'(u_migrate.g_slot[0].u_slot.state);
  assign all_copying = u_migrate.g_slot[0].u_slot.copying;
  assign all_copied = u_migrate.g_slot[0].u_slot.copied;
  assign next_line = u_migrate.g_slot[0].u_slot.next_line;
  assign target_page = GX_CPAGE_W'(16) + GX_CPAGE_W'(target_frame);

  // Places a copied line passes, from the copy read to the copy write
  always_comb begin
    place_valid[0] = read_pending;
    place_line[0]  = read_line;
    place_value[0] = read_value;
    for (int bank = 0; bank < 2; bank++) begin
      place_valid[1+bank] = u_migrate.u_buffer.g_part[FAR_CHAN].filled[bank] != '0;
      place_line[1+bank]  = u_migrate.u_buffer.g_part[FAR_CHAN].tags[bank][0].line;
    end
    place_value[1] = u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[0].u_ram.g_flops.memory[0][7:0];
    place_value[2] = u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[1].u_ram.g_flops.memory[0][7:0];
    place_valid[3] = u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[0].stage_valid;
    place_line[3] = u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[0].stage_line.line;
    place_value[3] = u_migrate.u_buffer.g_part[FAR_CHAN].ram_data[0][7:0];
    place_valid[4] = u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[0].hold_valid;
    place_line[4] = u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[0].hold_line.line;
    place_value[4] = u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[0].hold_data[7:0];
    place_valid[5] = u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[1].stage_valid;
    place_line[5] = u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[1].stage_line.line;
    place_value[5] = u_migrate.u_buffer.g_part[FAR_CHAN].ram_data[1][7:0];
    place_valid[6] = u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[1].hold_valid;
    place_line[6] = u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[1].hold_line.line;
    place_value[6] = u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[1].hold_data[7:0];
    place_valid[7] = write_pending;
    place_line[7] = write_line;
    place_value[7] = target_value;

    place_count = '0;
    places_distinct = 1'b1;
    places_copying = 1'b1;
    watched_data = 1'b1;
    for (int first = 0; first < PLACES; first++) begin
      place_count += (GX_LINE_W + 1)'(place_valid[first]);
      places_copying &= !place_valid[first] || all_copying[place_line[first]];
      watched_data &= !place_valid[first] || place_line[first] != watched
          || place_value[first] == source_value;
      for (int second = first + 1; second < PLACES; second++) begin
        places_distinct &= !place_valid[first] || !place_valid[second]
            || place_line[first] != place_line[second];
      end
    end

    for (int line = 0; line < LINES; line++) begin
      issued[line] = 32'(next_line) > line;
    end
    token_mask = token_pending ? LINES'(1) << token_line : '0;
    buffer_count = 4'(u_migrate.u_buffer.g_part[FAR_CHAN].free_count)
        + 4'(u_migrate.u_buffer.g_part[FAR_CHAN].filled[0])
        + 4'(u_migrate.u_buffer.g_part[FAR_CHAN].filled[1]);
    if (state != SLOT_FREE) begin
      buffer_count += 4'(u_migrate.g_slot[0].u_slot.credit)
          + 4'(u_migrate.g_slot[0].u_slot.tokens_out);
    end

    outputs_addressed = stage_addressed[0] && stage_addressed[1];
  end

  // Every output stage of the far part writes the watched page

  for (genvar bank = 0; bank < 2; bank++) begin : g_stage_check
    always_comb begin
      stage_addressed[bank] = 1'b1;
      if (u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[bank].stage_valid) begin
        stage_addressed[bank] &=
            u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[bank].stage_line.target == NEAR_CHAN
            && u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[bank].stage_line.slot == '0
            && u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[bank].stage_line.caddr
            == {target_page, u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[bank].stage_line.line};
      end
      if (u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[bank].hold_valid) begin
        stage_addressed[bank] &=
            u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[bank].hold_line.target == NEAR_CHAN
            && u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[bank].hold_line.slot == '0
            && u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[bank].hold_line.caddr
            == {target_page, u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[bank].hold_line.line};
      end
    end
  end

  // Slot steps of the one migration
  i_before_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      requested && !u_migrate.request_valid || (state == SLOT_FREE && !frame_given && !committed));

  i_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) !u_migrate.request_valid || requested);

  i_migrating :
  assert property (@(posedge clk) disable iff (!rst_n)
      !requested || u_migrate.request_valid || committed
      || state inside {SLOT_FRAME, SLOT_INSTALL, SLOT_COPY, SLOT_COMMIT});

  i_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !committed || (state inside {SLOT_DRAIN, SLOT_FREE} && requested));

  i_frame_given :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_given == (committed || state inside {SLOT_INSTALL, SLOT_COPY, SLOT_COMMIT}));

  i_other_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      3'(u_migrate.g_slot[1].u_slot.state) == SLOT_FREE && !u_migrate.g_slot[1].u_slot.active);

  i_slot_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(state inside {SLOT_INSTALL, SLOT_COPY, SLOT_COMMIT})
      || (u_migrate.g_slot[0].u_slot.dst_cpage == target_page
      && u_migrate.g_slot[0].u_slot.dst_chan == NEAR_CHAN));

  i_slot_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(state inside {SLOT_COPY, SLOT_COMMIT}) || u_migrate.g_slot[0].u_slot.src_chan == FAR_CHAN);

  i_operation_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_migrate.g_slot[0].u_slot.op_sent == (state == SLOT_INSTALL ? install_pending :
      state == SLOT_COMMIT ? commit_pending : 1'b0)
      && (!install_pending || state == SLOT_INSTALL) && (!commit_pending || state == SLOT_COMMIT));

  i_reported_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(u_migrate.g_slot[0].u_slot.report || u_migrate.g_slot[0].u_slot.release_frame)
      || state == SLOT_DRAIN);

  // Copy state of each line against the tokens and the counters
  i_lines_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      state inside {SLOT_FREE, SLOT_FRAME, SLOT_INSTALL}
      || (all_copying | all_copied | token_mask) == issued);

  i_token_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !token_pending || (state == SLOT_COPY && next_line != '0
      && (GX_LINE_W + 1)'(token_line) == next_line - 1'b1
      && !all_copying[token_line] && !all_copied[token_line]));

  i_copying_in_copy :
  assert property (@(posedge clk) disable iff (!rst_n) all_copying == '0 || state == SLOT_COPY);

  i_places_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) places_distinct && places_copying);

  i_places_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == SLOT_FREE || ((GX_LINE_W + 1)'($countones(
      all_copying
  )) == place_count && u_migrate.g_slot[0].u_slot.tokens_out == (GX_LINE_W + 2)'(token_pending) +
      (GX_LINE_W + 2)'(read_pending) && u_migrate.g_slot[0].u_slot.writes_out ==
      (GX_LINE_W + 2)'(place_count) - (GX_LINE_W + 2)'(read_pending)));

  i_buffer_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(buffer_count) == BUFFER_LINES
      && !(u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[0].stage_valid
      && u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[0].hold_valid)
      && !(u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[1].stage_valid
      && u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[1].hold_valid)
      && !u_migrate.u_buffer.g_part[NEAR_CHAN].g_bank[0].stage_valid
      && !u_migrate.u_buffer.g_part[NEAR_CHAN].g_bank[0].hold_valid
      && !u_migrate.u_buffer.g_part[NEAR_CHAN].g_bank[1].stage_valid
      && !u_migrate.u_buffer.g_part[NEAR_CHAN].g_bank[1].hold_valid
      && u_migrate.u_buffer.g_part[NEAR_CHAN].filled == '0);

  i_outputs_addressed :
  assert property (@(posedge clk) disable iff (!rst_n) outputs_addressed);

  i_port_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_migrate.u_buffer.g_port[NEAR_CHAN].lock_valid
      || (u_migrate.u_buffer.g_port[NEAR_CHAN].lock_index == 2'(2 * FAR_CHAN)
      && u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[0].hold_valid)
      || (u_migrate.u_buffer.g_port[NEAR_CHAN].lock_index == 2'(2 * FAR_CHAN + 1)
      && u_migrate.u_buffer.g_part[FAR_CHAN].g_bank[1].hold_valid));

  // Held and mirrored writes of the watched line
  i_held_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_count <= HELD_W'(1) && queued_valid == (held_count != '0)
      && 32'(u_migrate.g_slot[0].u_slot.held) == 2 * 32'(held_count));

  i_queued_copying :
  assert property (@(posedge clk) disable iff (!rst_n)
      !queued_valid || committed || (active && (copying || copied)));

  // Shadow of the last write to the watched line
  i_untouched_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      committed || copying || copied || source_value == last_value);

  i_copying_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      committed || !copying || (queued_valid ? queued_value : source_value) == last_value);

  i_copy_data :
  assert property (@(posedge clk) disable iff (!rst_n) committed || watched_data);

  // A copied line holds the last write in the destination, so a read after
  // the commit, which goes there, returns it
  a_copied_line_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(active && copied) || (queued_valid ? queued_value : target_value) == last_value);

  a_commit_after_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mop_valid && mop.kind == GX_MOP_COMMIT) || copied);

  a_copy_write_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      !write_fire || creq[NEAR_CHAN].caddr[GX_LINE_W-1:0] == creq[NEAR_CHAN].source[GX_LINE_W-1:0]);

  // Reach a copied line with a held write still queued
  c_copied_with_held :
  cover property (@(posedge clk) disable iff (!rst_n) active && copied && queued_valid);

  c_copied_after_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      active && copied && held_before_copy && !queued_valid);

  c_mirrored_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      active && copied && !queued_valid && translate_host);

endmodule
