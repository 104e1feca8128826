// =============================================================================
// rw_lnk_rx.sv
// Link receive, VC queues and header decode
// =============================================================================

module rw_lnk_rx
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_peer_lost,

  // Link receive lanes
  input logic                   i_rx_hdr_vld,
  input rw_hflit_t              i_rx_hdr,
  input logic                   i_rx_dat_vld,
  input logic      [FLIT_W-1:0] i_rx_dat,
  input rw_dtag_t               i_rx_dtag,

  // Credits returned by the peer
  output logic     o_crd_vld,
  output rw_lcrd_t o_crd,

  // Engine event sources
  output logic    o_req_vld,
  output rw_evt_t o_req_evt,
  input  logic    i_req_pop,
  output logic    o_snp_vld,
  output rw_evt_t o_snp_evt,
  input  logic    i_snp_pop,
  output logic    o_rsp_vld,
  output rw_evt_t o_rsp_evt,
  input  logic    i_rsp_pop,
  output logic    o_dat_vld,
  output rw_evt_t o_dat_evt,
  input  logic    i_dat_pop,

  // Response-arrived flag, response VC on port 0 and data VC on port 1
  output logic    [1:0] o_arr_vld,
  output rw_trk_t [1:0] o_arr_trk,

  // Data buffer write
  output logic     o_dbw_vld,
  output rw_slot_t o_dbw_slot,
  output logic     o_dbw_beat,
  output rw_beat_t o_dbw_data
);

  localparam int N_VC = 4;
  localparam int HDR_W = $bits(rw_lhdr_t);

  // ---------------------------------------------------------------------------
  // Slot to VC steering
  // ---------------------------------------------------------------------------

  // A flit holds at most one header per VC, so every queue takes at most one
  // push a cycle and the slot mux is one-hot.
  logic                rx_en;
  logic     [N_VC-1:0] vc_push;
  rw_lhdr_t [N_VC-1:0] vc_hdr;

  assign rx_en = !i_peer_lost;

  always_comb begin
    vc_push = '0;
    vc_hdr  = '0;
    for (int vc = 0; vc < N_VC; vc++) begin
      for (int slot = 0; slot < LHDR_SLOTS; slot++) begin
        if (i_rx_hdr.hdr[slot].vld && (int'(i_rx_hdr.hdr[slot].vc) == vc)) begin
          vc_push[vc] = rx_en && i_rx_hdr_vld;
          vc_hdr[vc]  = vc_hdr[vc] | i_rx_hdr.hdr[slot];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // VC queues
  // ---------------------------------------------------------------------------

  rw_lhdr_t                           req_head;
  rw_lhdr_t                           snp_head;
  rw_lhdr_t                           rsp_head;
  rw_lhdr_t                           dat_head;
  logic                               dat_head_vld;
  logic     [$clog2(LNK_REQ_Q+1)-1:0] req_count;
  logic     [$clog2(LNK_SNP_Q+1)-1:0] snp_count;
  logic     [$clog2(LNK_RSP_Q+1)-1:0] rsp_count;
  logic     [$clog2(LNK_DAT_Q+1)-1:0] dat_count;

  rw_lnk_rx_queue #(
    .DEPTH(LNK_REQ_Q),
    .WIDTH(HDR_W)
  ) u_req_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (vc_push[VC_REQ]),
    .i_data (vc_hdr[VC_REQ]),
    .i_pop  (i_req_pop),
    .o_vld  (o_req_vld),
    .o_data (req_head),
    .o_count(req_count)
  );

  rw_lnk_rx_queue #(
    .DEPTH(LNK_SNP_Q),
    .WIDTH(HDR_W)
  ) u_snp_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (vc_push[VC_SNP]),
    .i_data (vc_hdr[VC_SNP]),
    .i_pop  (i_snp_pop),
    .o_vld  (o_snp_vld),
    .o_data (snp_head),
    .o_count(snp_count)
  );

  rw_lnk_rx_queue #(
    .DEPTH(LNK_RSP_Q),
    .WIDTH(HDR_W)
  ) u_rsp_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (vc_push[VC_RSP]),
    .i_data (vc_hdr[VC_RSP]),
    .i_pop  (i_rsp_pop),
    .o_vld  (o_rsp_vld),
    .o_data (rsp_head),
    .o_count(rsp_count)
  );

  rw_lnk_rx_queue #(
    .DEPTH(LNK_DAT_Q),
    .WIDTH(HDR_W)
  ) u_dat_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (vc_push[VC_DAT]),
    .i_data (vc_hdr[VC_DAT]),
    .i_pop  (i_dat_pop),
    .o_vld  (dat_head_vld),
    .o_data (dat_head),
    .o_count(dat_count)
  );

  // ---------------------------------------------------------------------------
  // Response-arrived flags
  // ---------------------------------------------------------------------------

  // Set straight from the port, so the flag is visible before any snoop that
  // arrived in the same or a later flit can reach the engine lookup.
  assign o_arr_vld[0] = vc_push[VC_RSP] && (int'(vc_hdr[VC_RSP].dst_trk) < N_TRK);
  assign o_arr_vld[1] = vc_push[VC_DAT] && (int'(vc_hdr[VC_DAT].dst_trk) < N_TRK);
  assign o_arr_trk[0] = vc_hdr[VC_RSP].dst_trk[TRK_IDX_W-1:0];
  assign o_arr_trk[1] = vc_hdr[VC_DAT].dst_trk[TRK_IDX_W-1:0];

  // ---------------------------------------------------------------------------
  // Event decode
  // ---------------------------------------------------------------------------

  // Fields common to every link event
  rw_lhdr_t [N_VC-1:0] head;
  rw_evt_t  [N_VC-1:0] base;

  assign head[VC_REQ] = req_head;
  assign head[VC_SNP] = snp_head;
  assign head[VC_RSP] = rsp_head;
  assign head[VC_DAT] = dat_head;

  for (genvar vc = 0; vc < N_VC; vc++) begin : g_base
    always_comb begin
      base[vc]           = '0;
      base[vc].addr      = head[vc].addr;
      base[vc].peer_trk  = head[vc].src_trk;
      base[vc].peer_slot = head[vc].slot;
      base[vc].cst       = head[vc].cst;
      base[vc].dirty     = head[vc].dirty;
      base[vc].poison    = head[vc].poison;
      base[vc].nh        = head[vc].nh;
    end
  end

  // Error code of the side that owns a tracker
  function automatic rw_ecode_e side_err(rw_kind_e kind);
    if (kind == KIND_OTRK || kind == KIND_SNP_IN) begin
      side_err = EV_H_L_ERR;
    end else begin
      side_err = EV_A_F_ERR;
    end
  endfunction

  always_comb begin
    o_req_evt = base[VC_REQ];
    case (req_head.op)
      OP_RD_SHARED:    o_req_evt.code = req_head.nh ? EV_A_L_RDS_NH : EV_A_L_RDS;
      OP_RD_UNIQUE:    o_req_evt.code = req_head.nh ? EV_A_L_RDU_NH : EV_A_L_RDU;
      OP_CLEAN_UNIQUE: o_req_evt.code = EV_A_L_CLU;
      OP_WRITE_BACK:   o_req_evt.code = EV_A_L_WB;
      OP_EVICT:        o_req_evt.code = EV_A_L_EVICT;
      default:         o_req_evt.code = EV_A_F_ERR;
    endcase
  end

  always_comb begin
    o_snp_evt = base[VC_SNP];
    case (snp_head.op)
      OP_SNP_SHARED: o_snp_evt.code = EV_H_L_SNPS;
      OP_SNP_UNIQUE: o_snp_evt.code = EV_H_L_SNPU;
      OP_BACK_INV:   o_snp_evt.code = EV_H_L_BINV;
      default:       o_snp_evt.code = EV_H_L_ERR;
    endcase
  end

  // Responses and data headers are routed by the kind of the receiving tracker
  rw_trk_t  rsp_trk;
  rw_kind_e rsp_kind;
  logic     rsp_trk_ok;
  rw_trk_t  dat_trk;
  rw_kind_e dat_kind;
  logic     dat_trk_ok;

  assign rsp_trk    = rsp_head.dst_trk[TRK_IDX_W-1:0];
  assign rsp_kind   = trk_kind(rsp_trk);
  assign rsp_trk_ok = (int'(rsp_head.dst_trk) < N_TRK);
  assign dat_trk    = dat_head.dst_trk[TRK_IDX_W-1:0];
  assign dat_kind   = trk_kind(dat_trk);
  assign dat_trk_ok = (int'(dat_head.dst_trk) < N_TRK);

  always_comb begin
    o_rsp_evt         = base[VC_RSP];
    o_rsp_evt.trk_vld = rsp_trk_ok;
    o_rsp_evt.trk     = rsp_trk;
    o_rsp_evt.code    = rsp_trk_ok ? side_err(rsp_kind) : EV_H_L_ERR;
    if (rsp_trk_ok && rsp_kind == KIND_OTRK) begin
      case (rsp_head.op)
        OP_COMP:        o_rsp_evt.code = EV_H_L_COMP;
        OP_WR_GO:       o_rsp_evt.code = EV_H_L_WRGO;
        OP_OWNED_LOCAL: o_rsp_evt.code = EV_H_L_OWNED;
        OP_STALE:       o_rsp_evt.code = EV_H_L_STALE;
        default:        o_rsp_evt.code = EV_H_L_ERR;
      endcase
    end else if (rsp_trk_ok && (rsp_kind == KIND_ITRK || rsp_kind == KIND_SNP_OUT)) begin
      if (rsp_head.op == OP_SNP_RSP) begin
        o_rsp_evt.code = EV_A_L_SNPRSP;
      end
    end
  end

  always_comb begin
    o_dat_evt         = base[VC_DAT];
    o_dat_evt.trk_vld = dat_trk_ok;
    o_dat_evt.trk     = dat_trk;
    o_dat_evt.code    = dat_trk_ok ? side_err(dat_kind) : EV_H_L_ERR;
    if (dat_trk_ok) begin
      case (dat_head.op)
        OP_COMP_DATA: begin
          if (dat_kind == KIND_OTRK) begin
            o_dat_evt.code = EV_H_L_COMPDATA;
          end
        end
        OP_SNP_RSP_DATA: begin
          if (dat_kind == KIND_ITRK || dat_kind == KIND_SNP_OUT) begin
            o_dat_evt.code = EV_A_L_SNPRSPDATA;
          end
        end
        OP_WR_DATA: begin
          if (dat_kind == KIND_ITRK) begin
            o_dat_evt.code = EV_A_L_WRDATA;
          end
        end
        default: begin
          o_dat_evt.code = side_err(dat_kind);
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Data flits and returned credits
  // ---------------------------------------------------------------------------

  // Data flits are written by tag and never refused. Poison travels in the
  // data header, so the tag bit is not stored.
  logic     dbw_vld_r;
  rw_slot_t dbw_slot_r;
  logic     dbw_beat_r;
  rw_beat_t dbw_data_r;
  logic     crd_vld_r;
  rw_lcrd_t crd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dbw_vld_r <= 1'b0;
      crd_vld_r <= 1'b0;
    end else begin
      dbw_vld_r <= rx_en && i_rx_dat_vld && (int'(i_rx_dtag.slot) < N_SLOT);
      crd_vld_r <= rx_en && i_rx_hdr_vld && (i_rx_hdr.crd != '0);
    end
  end

  // Loaded in every cycle and read only under their valid flops, which
  // saves a hold multiplexer on each of the 256 data bits
  always_ff @(posedge i_clk) begin
    dbw_slot_r <= i_rx_dtag.slot[SLOT_IDX_W-1:0];
    dbw_beat_r <= i_rx_dtag.beat;
    dbw_data_r <= i_rx_dat;
    crd_r      <= i_rx_hdr.crd;
  end

  assign o_dbw_vld  = dbw_vld_r;
  assign o_dbw_slot = dbw_slot_r;
  assign o_dbw_beat = dbw_beat_r;
  assign o_dbw_data = dbw_data_r;
  assign o_crd_vld  = crd_vld_r;
  assign o_crd      = crd_r;

  // ---------------------------------------------------------------------------
  // Data headers
  // ---------------------------------------------------------------------------

  // Both data flits of a message arrive no later than its header, so a data
  // header is offered as soon as it is queued. Its beat 1 is in the buffer two
  // cycles after arrival at most, ahead of any commit that could free the slot.
  assign o_dat_vld  = dat_head_vld;

  // Counts are bounded by the credits, and the VC tag is implied by the queue
  logic unused_fields;
  assign unused_fields = ^{req_count, snp_count, rsp_count, dat_count, i_rx_dtag.poison,
                           req_head.vld, req_head.vc, req_head.dst_trk,
                           snp_head.vld, snp_head.vc, snp_head.dst_trk,
                           rsp_head.vld, rsp_head.vc, dat_head.vld, dat_head.vc};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [N_VC-1:0][1:0] vc_hits;

  always_comb begin
    vc_hits = '0;
    for (int vc = 0; vc < N_VC; vc++) begin
      for (int slot = 0; slot < LHDR_SLOTS; slot++) begin
        if (i_rx_hdr.hdr[slot].vld && (int'(i_rx_hdr.hdr[slot].vc) == vc)) begin
          vc_hits[vc] = vc_hits[vc] + 1'b1;
        end
      end
    end
  end

  for (genvar vc = 0; vc < N_VC; vc++) begin : g_vc_chk
    a_one_hdr_per_vc :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      i_rx_hdr_vld && rx_en |-> (vc_hits[vc] <= 2'd1)
    );
  end

  // Every data header arrives with or after the second data flit of its
  // message
  localparam int AHEAD_W = $clog2(LNK_DAT_Q + 1) + 1;

  logic               dat_done;
  logic [AHEAD_W-1:0] dat_ahead_r;
  logic [AHEAD_W-1:0] dat_ahead;

  assign dat_done  = rx_en && i_rx_dat_vld && i_rx_dtag.beat && (int'(i_rx_dtag.slot) < N_SLOT);
  assign dat_ahead = dat_ahead_r + AHEAD_W'(dat_done) - AHEAD_W'(vc_push[VC_DAT]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dat_ahead_r <= '0;
    end else if (!i_peer_lost) begin
      dat_ahead_r <= dat_ahead;
    end
  end

  a_data_before_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_peer_lost |-> !dat_ahead[AHEAD_W-1]);

  a_req_credit :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    vc_push[VC_REQ] |-> (int'(req_count) < LNK_REQ_Q)
  );

  a_snp_credit :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    vc_push[VC_SNP] |-> (int'(snp_count) < LNK_SNP_Q)
  );

  a_rsp_credit :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    vc_push[VC_RSP] |-> (int'(rsp_count) < LNK_RSP_Q)
  );

  a_dat_credit :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    vc_push[VC_DAT] |-> (int'(dat_count) < LNK_DAT_Q)
  );

  a_data_slot_range :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_rx_dat_vld && rx_en |-> (int'(i_rx_dtag.slot) < N_SLOT)
  );

  a_pop_valid :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (!i_req_pop || o_req_vld) && (!i_snp_pop || o_snp_vld) &&
    (!i_rsp_pop || o_rsp_vld) && (!i_dat_pop || o_dat_vld)
  );
`endif

endmodule
