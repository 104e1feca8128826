// =============================================================================
// rw_fab_rx_data.sv
// Fabric data ingress, staging and event queue
// =============================================================================

module rw_fab_rx_data
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Fabric data channel
  input  logic        i_vld,
  input  rw_fab_dat_t i_dat,
  output logic        o_crd,

  // Data buffer write
  output logic     o_dbw_vld,
  output rw_slot_t o_dbw_slot,
  output logic     o_dbw_beat,
  output rw_beat_t o_dbw_data,

  // Engine event
  output logic    o_vld,
  output rw_evt_t o_evt,
  input  logic    i_pop
);

  localparam int EVT_Q = FAB_DAT_Q / 2;
  localparam int ID_USED_W = TRK_IDX_W + SLOT_IDX_W;

  typedef struct packed {
    rw_ecode_e code;
    logic      ok;
    rw_node_t  home;
    rw_fid_t   id;
    rw_fid_t   dbid;
    rw_cst_e   cst;
    logic      dirty;
    logic      poison;
  } dat_evt_t;

  localparam int EVT_W = $bits(dat_evt_t);

  // ---------------------------------------------------------------------------
  // Decode at capture
  // ---------------------------------------------------------------------------

  // The data goes straight into the slot named by the ID, so a message whose
  // tracker kind or slot is wrong is never written and becomes an error event.
  rw_trk_t   in_trk;
  rw_kind_e  in_kind;
  logic      in_id_ok;
  logic      in_match;
  rw_ecode_e in_code;
  dat_evt_t  in_evt;

  assign in_trk = id_trk(i_dat.id);
  assign in_kind = trk_kind(in_trk);
  assign in_id_ok = (int'(in_trk) < N_TRK) && (int'(id_slot(
      i_dat.id
  )) < N_SLOT) && (i_dat.id[FID_W-1:ID_USED_W] == '0);

  always_comb begin
    in_match = 1'b0;
    in_code  = EV_A_F_ERR;
    case (i_dat.op)
      OP_COMP_DATA: begin
        in_match = (in_kind == KIND_ITRK);
        in_code  = EV_A_F_COMPDATA;
      end
      OP_SNP_RSP_DATA: begin
        in_match = (in_kind == KIND_OTRK) || (in_kind == KIND_SNP_IN);
        in_code  = EV_H_F_SNPRSPDATA;
      end
      OP_WR_DATA: begin
        in_match = (in_kind == KIND_OTRK);
        in_code  = EV_H_F_WRDATA;
      end
      default: begin
        in_match = 1'b0;
        in_code  = EV_A_F_ERR;
      end
    endcase
  end

  always_comb begin
    in_evt        = '0;
    in_evt.ok     = in_id_ok && in_match;
    in_evt.code   = in_evt.ok ? in_code : EV_A_F_ERR;
    in_evt.home   = i_dat.home;
    in_evt.id     = i_dat.id;
    in_evt.dbid   = i_dat.dbid;
    in_evt.cst    = i_dat.cst;
    in_evt.dirty  = i_dat.dirty;
    in_evt.poison = i_dat.poison;
  end

  // ---------------------------------------------------------------------------
  // Staging register
  // ---------------------------------------------------------------------------

  // The only beat storage of the channel. The data buffer write port takes a
  // beat every cycle, so a staged beat leaves in the cycle after its capture
  // and the register is loaded every cycle.
  logic     stage_vld_r;
  logic     stage_beat_r;
  rw_beat_t stage_data_r;
  dat_evt_t stage_evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_vld_r <= 1'b0;
    end else begin
      stage_vld_r <= i_vld;
    end
  end

  always_ff @(posedge i_clk) begin
    stage_beat_r <= i_dat.beat;
    stage_data_r <= i_dat.data;
    stage_evt_r  <= in_evt;
  end

  assign o_dbw_vld  = stage_vld_r && stage_evt_r.ok;
  assign o_dbw_slot = id_slot(stage_evt_r.id);
  assign o_dbw_beat = stage_beat_r;
  assign o_dbw_data = stage_data_r;

  // ---------------------------------------------------------------------------
  // Event queue
  // ---------------------------------------------------------------------------

  // An event is queued once beat 1 is written, so its slot is complete
  // before the engine sees it
  logic                           evt_push;
  dat_evt_t                       evt_head;
  logic     [$clog2(EVT_Q+1)-1:0] evt_count;

  assign evt_push = stage_vld_r && stage_beat_r;

  rw_head_fifo #(
    .DEPTH(EVT_Q),
    .WIDTH(EVT_W)
  ) u_evt_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (evt_push),
    .i_data (stage_evt_r),
    .i_pop  (i_pop),
    .o_vld  (o_vld),
    .o_data (evt_head),
    .o_count(evt_count)
  );

  always_comb begin
    o_evt          = '0;
    o_evt.code     = evt_head.code;
    o_evt.trk_vld  = evt_head.ok;
    o_evt.trk      = id_trk(evt_head.id);
    o_evt.node     = evt_head.home;
    o_evt.id       = evt_head.id;
    o_evt.aux_node = evt_head.home;
    o_evt.aux_id   = evt_head.dbid;
    o_evt.cst      = evt_head.cst;
    o_evt.dirty    = evt_head.dirty;
    o_evt.poison   = evt_head.poison;
  end

  // ---------------------------------------------------------------------------
  // Credit return
  // ---------------------------------------------------------------------------

  // Both beat credits of a message come back when its event is taken
  rw_port_credit #(
    .DEPTH (FAB_DAT_Q),
    .FREE_W(2)
  ) u_credit (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_free ({i_pop, 1'b0}),
    .o_crd  (o_crd)
  );

  // Target and source are checked by the fabric and not kept
  logic unused_fields;
  assign unused_fields = ^{i_dat.tgt, i_dat.src, evt_count};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic expect_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_beat_r <= 1'b0;
    end else if (i_vld) begin
      expect_beat_r <= ~i_dat.beat;
    end
  end

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld |-> (i_dat.beat == expect_beat_r));

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_vld);

  // Beat 1 goes to the slot of the beat 0 before it
  logic     staged_b0_r;
  rw_slot_t staged_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_b0_r <= 1'b0;
    end else if (stage_vld_r) begin
      staged_b0_r <= !stage_beat_r;
    end
  end

  always_ff @(posedge i_clk) begin
    staged_slot_r <= o_dbw_slot;
  end

  a_beat1_slot :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_dbw_vld && o_dbw_beat |-> staged_b0_r && (o_dbw_slot == staged_slot_r)
  );

  a_event_room :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    evt_push |-> (int'(evt_count) < EVT_Q) || i_pop
  );
`endif

endmodule
