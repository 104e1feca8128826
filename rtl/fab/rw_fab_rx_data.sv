// =============================================================================
// rw_fab_rx_data.sv
// Fabric data ingress, beat queue and decode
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
  input  logic     i_dbw_rdy,

  // Engine event
  output logic    o_vld,
  output rw_evt_t o_evt,
  input  logic    i_pop
);

  localparam int DEPTH = FAB_DAT_Q;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int ID_USED_W = TRK_IDX_W + SLOT_IDX_W;
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  typedef struct packed {
    rw_ecode_e code;
    logic      ok;
    logic      beat;
    rw_node_t  home;
    rw_fid_t   id;
    rw_fid_t   dbid;
    rw_cst_e   cst;
    logic      dirty;
    logic      poison;
  } beat_hdr_t;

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
  beat_hdr_t in_hdr;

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
    in_hdr        = '0;
    in_hdr.ok     = in_id_ok && in_match;
    in_hdr.code   = in_hdr.ok ? in_code : EV_A_F_ERR;
    in_hdr.beat   = i_dat.beat;
    in_hdr.home   = i_dat.home;
    in_hdr.id     = i_dat.id;
    in_hdr.dbid   = i_dat.dbid;
    in_hdr.cst    = i_dat.cst;
    in_hdr.dirty  = i_dat.dirty;
    in_hdr.poison = i_dat.poison;
  end

  // ---------------------------------------------------------------------------
  // Beat queue
  // ---------------------------------------------------------------------------

  // Push, data buffer write and event pointers walk one ring. An entry is
  // freed, and its credit returned, when the event pointer passes it: a first
  // beat once written, a second beat when the engine takes the event.
  logic      [PTR_W-1:0] wr_ptr_r;
  logic      [PTR_W-1:0] dbw_ptr_r;
  logic      [PTR_W-1:0] rd_ptr_r;
  logic      [CNT_W-1:0] count_r;
  logic      [CNT_W-1:0] count_nxt;
  logic      [CNT_W-1:0] unwritten_r;
  logic      [CNT_W-1:0] unwritten_nxt;
  beat_hdr_t             hdr_r         [DEPTH];
  rw_beat_t              data_r        [DEPTH];

  logic                  push;
  logic                  dbw_adv;
  logic                  rd_adv;
  logic                  rd_written;
  beat_hdr_t             dbw_hdr;
  beat_hdr_t             rd_hdr;

  assign push = i_vld;

  always_ff @(posedge i_clk) begin
    if (push) begin
      hdr_r[wr_ptr_r]  <= in_hdr;
      data_r[wr_ptr_r] <= i_dat.data;
    end
  end

  always_comb begin
    count_nxt     = count_r;
    unwritten_nxt = unwritten_r;
    case ({
      push, rd_adv
    })
      2'b10:   count_nxt = count_r + 1'b1;
      2'b01:   count_nxt = count_r - 1'b1;
      default: count_nxt = count_r;
    endcase
    case ({
      push, dbw_adv
    })
      2'b10:   unwritten_nxt = unwritten_r + 1'b1;
      2'b01:   unwritten_nxt = unwritten_r - 1'b1;
      default: unwritten_nxt = unwritten_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      dbw_ptr_r   <= '0;
      rd_ptr_r    <= '0;
      count_r     <= '0;
      unwritten_r <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= (wr_ptr_r == LAST) ? '0 : wr_ptr_r + 1'b1;
      end
      if (dbw_adv) begin
        dbw_ptr_r <= (dbw_ptr_r == LAST) ? '0 : dbw_ptr_r + 1'b1;
      end
      if (rd_adv) begin
        rd_ptr_r <= (rd_ptr_r == LAST) ? '0 : rd_ptr_r + 1'b1;
      end
      count_r     <= count_nxt;
      unwritten_r <= unwritten_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Data buffer write
  // ---------------------------------------------------------------------------

  assign dbw_hdr    = hdr_r[dbw_ptr_r];
  assign o_dbw_vld  = (unwritten_r != '0) && dbw_hdr.ok;
  assign o_dbw_slot = id_slot(dbw_hdr.id);
  assign o_dbw_beat = dbw_hdr.beat;
  assign o_dbw_data = data_r[dbw_ptr_r];
  assign dbw_adv    = (unwritten_r != '0) && (!dbw_hdr.ok || i_dbw_rdy);

  // ---------------------------------------------------------------------------
  // Event
  // ---------------------------------------------------------------------------

  assign rd_hdr     = hdr_r[rd_ptr_r];
  assign rd_written = (count_r != unwritten_r);
  assign o_vld      = rd_written && rd_hdr.beat;
  assign rd_adv     = rd_written && (!rd_hdr.beat || i_pop);

  always_comb begin
    o_evt          = '0;
    o_evt.code     = rd_hdr.code;
    o_evt.trk_vld  = rd_hdr.ok;
    o_evt.trk      = id_trk(rd_hdr.id);
    o_evt.node     = rd_hdr.home;
    o_evt.id       = rd_hdr.id;
    o_evt.aux_node = rd_hdr.home;
    o_evt.aux_id   = rd_hdr.dbid;
    o_evt.cst      = rd_hdr.cst;
    o_evt.dirty    = rd_hdr.dirty;
    o_evt.poison   = rd_hdr.poison;
  end

  // ---------------------------------------------------------------------------
  // Credit return
  // ---------------------------------------------------------------------------

  rw_port_credit #(
    .DEPTH(DEPTH)
  ) u_credit (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_free (rd_adv),
    .o_crd  (o_crd)
  );

  // Target and op are checked at capture and not kept
  logic unused_fields;
  assign unused_fields = ^{i_dat.tgt, i_dat.src, dbw_hdr.code, dbw_hdr.home, dbw_hdr.dbid,
                           dbw_hdr.cst, dbw_hdr.dirty, dbw_hdr.poison};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  rw_slot_t dbw_slot_q;

  always_ff @(posedge i_clk) begin
    dbw_slot_q <= o_dbw_slot;
  end

  logic expect_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_beat_r <= 1'b0;
    end else if (i_vld) begin
      expect_beat_r <= ~i_dat.beat;
    end
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld |-> (int'(count_r) < DEPTH));

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld |-> (i_dat.beat == expect_beat_r));

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_vld);

  a_unwritten_le_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unwritten_r <= count_r);

  logic dbw_wait;

  assign dbw_wait = o_dbw_vld && !i_dbw_rdy;

  a_dbw_stable :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    dbw_wait |=> o_dbw_vld && (o_dbw_slot == dbw_slot_q)
  );
`endif

endmodule
