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
  assign mop_ready = {CFG.hosts{bank_ready}};
  assign translate_host = translate_pick == PICK_HOST && host_write;
  assign translate_token = translate_pick == PICK_TOKEN && token_pending;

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
        mev_valid = token_pending;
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

      if (translate_host) begin
        last_value <= write_value;
        if (!active || (!copying && !copied)) begin
          source_value <= write_value;
        end else if (copying || queued_valid) begin
          queued_valid <= 1'b1;
          queued_value <= write_value;
          if (copying) begin
            held_count <= held_count + HELD_W'(1);
            held_before_copy <= 1'b1;
          end
        end else begin
          target_value <= write_value;
        end
      end else if (land_held) begin
        queued_valid <= 1'b0;
        held_count   <= '0;
      end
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

endmodule
