// =============================================================================
// rw_fab_if.sv
// Local fabric channels, decode and credit return
// =============================================================================

module rw_fab_if
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input logic     i_clk,
  input logic     i_rst_n,
  input rw_node_t i_node_id,

  // ---------------------------------------------------------------------------
  // Fabric receive channels
  // ---------------------------------------------------------------------------
  input  logic        i_rx_req_vld,
  input  rw_fab_req_t i_rx_req,
  output logic        o_rx_req_crd,
  input  logic        i_rx_snp_vld,
  input  rw_fab_snp_t i_rx_snp,
  output logic        o_rx_snp_crd,
  input  logic        i_rx_rsp_vld,
  input  rw_fab_rsp_t i_rx_rsp,
  output logic        o_rx_rsp_crd,
  input  logic        i_rx_dat_vld,
  input  rw_fab_dat_t i_rx_dat,
  output logic        o_rx_dat_crd,

  // ---------------------------------------------------------------------------
  // Fabric transmit channels
  // ---------------------------------------------------------------------------
  output logic        o_tx_req_vld,
  output rw_fab_req_t o_tx_req,
  input  logic        i_tx_req_crd,
  output logic        o_tx_snp_vld,
  output rw_fab_snp_t o_tx_snp,
  input  logic        i_tx_snp_crd,
  output logic        o_tx_rsp_vld,
  output rw_fab_rsp_t o_tx_rsp,
  input  logic        i_tx_rsp_crd,
  output logic        o_tx_dat_vld,
  output rw_fab_dat_t o_tx_dat,
  input  logic        i_tx_dat_crd,

  // ---------------------------------------------------------------------------
  // Engine event sources
  // ---------------------------------------------------------------------------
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

  // ---------------------------------------------------------------------------
  // Engine output queues: request, snoop, response, data
  // ---------------------------------------------------------------------------
  input  logic     [3:0] i_oq_vld,
  input  rw_omsg_t [3:0] i_oq_msg,
  output logic     [3:0] o_oq_afull,
  input  logic           i_park_vld,
  input  rw_node_t       i_park_node,
  input  rw_fid_t        i_park_id,
  output logic           o_park_rdy,

  // ---------------------------------------------------------------------------
  // Data buffer
  // ---------------------------------------------------------------------------
  output logic     o_dbw_vld,
  output rw_slot_t o_dbw_slot,
  output logic     o_dbw_beat,
  output rw_beat_t o_dbw_data,
  input  logic     i_dbw_rdy,
  output logic     o_dbr_vld,
  output rw_slot_t o_dbr_slot,
  output logic     o_dbr_free,
  input  logic     i_dbr_gnt,
  input  logic     i_dbr_dvld,
  input  logic     i_dbr_beat,
  input  rw_beat_t i_dbr_data
);

  localparam int FAB_CRD_W = 8;

  // ===========================================================================
  // Receive
  // ===========================================================================

  localparam int REQ_W = $bits(rw_fab_req_t);
  localparam int SNP_W = $bits(rw_fab_snp_t);
  localparam int RSP_W = $bits(rw_fab_rsp_t);

  rw_fab_req_t                           rx_req_head;
  rw_fab_snp_t                           rx_snp_head;
  rw_fab_rsp_t                           rx_rsp_head;
  logic        [$clog2(FAB_REQ_Q+1)-1:0] rx_req_count;
  logic        [$clog2(FAB_SNP_Q+1)-1:0] rx_snp_count;
  logic        [$clog2(FAB_RSP_Q+1)-1:0] rx_rsp_count;

  // ---------------------------------------------------------------------------
  // Request, snoop and response queues
  // ---------------------------------------------------------------------------

  rw_port_fifo #(
    .DEPTH(FAB_REQ_Q),
    .WIDTH(REQ_W)
  ) u_rx_req_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_rx_req_vld),
    .i_data (i_rx_req),
    .i_pop  (i_req_pop),
    .o_vld  (o_req_vld),
    .o_data (rx_req_head),
    .o_count(rx_req_count)
  );

  rw_port_credit #(
    .DEPTH(FAB_REQ_Q)
  ) u_rx_req_crd (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_free (i_req_pop),
    .o_crd  (o_rx_req_crd)
  );

  rw_port_fifo #(
    .DEPTH(FAB_SNP_Q),
    .WIDTH(SNP_W)
  ) u_rx_snp_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_rx_snp_vld),
    .i_data (i_rx_snp),
    .i_pop  (i_snp_pop),
    .o_vld  (o_snp_vld),
    .o_data (rx_snp_head),
    .o_count(rx_snp_count)
  );

  rw_port_credit #(
    .DEPTH(FAB_SNP_Q)
  ) u_rx_snp_crd (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_free (i_snp_pop),
    .o_crd  (o_rx_snp_crd)
  );

  // A combined SnpRsp with dirty set is dropped at the head, because the
  // SnpRspData that follows carries the same final state
  logic rx_rsp_head_vld;
  logic rx_rsp_drop;
  logic rx_rsp_pop;

  assign rx_rsp_drop = rx_rsp_head_vld && (rx_rsp_head.op == OP_SNP_RSP) && rx_rsp_head.dirty;
  assign rx_rsp_pop  = i_rsp_pop || rx_rsp_drop;
  assign o_rsp_vld   = rx_rsp_head_vld && !rx_rsp_drop;

  rw_port_fifo #(
    .DEPTH(FAB_RSP_Q),
    .WIDTH(RSP_W)
  ) u_rx_rsp_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_rx_rsp_vld),
    .i_data (i_rx_rsp),
    .i_pop  (rx_rsp_pop),
    .o_vld  (rx_rsp_head_vld),
    .o_data (rx_rsp_head),
    .o_count(rx_rsp_count)
  );

  rw_port_credit #(
    .DEPTH(FAB_RSP_Q)
  ) u_rx_rsp_crd (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_free (rx_rsp_pop),
    .o_crd  (o_rx_rsp_crd)
  );

  // ---------------------------------------------------------------------------
  // Request decode
  // ---------------------------------------------------------------------------

  always_comb begin
    o_req_evt      = '0;
    o_req_evt.addr = rx_req_head.addr;
    o_req_evt.node = rx_req_head.src;
    o_req_evt.id   = rx_req_head.id;
    case (rx_req_head.op)
      OP_RD_SHARED:    o_req_evt.code = EV_H_F_RDS;
      OP_RD_UNIQUE:    o_req_evt.code = EV_H_F_RDU;
      OP_CLEAN_UNIQUE: o_req_evt.code = EV_H_F_CLU;
      OP_WRITE_BACK:   o_req_evt.code = rx_req_head.owned ? EV_H_F_WB_O : EV_H_F_WB_M;
      OP_EVICT:        o_req_evt.code = EV_H_F_EVICT;
      default:         o_req_evt.code = EV_A_F_ERR;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Snoop decode
  // ---------------------------------------------------------------------------

  always_comb begin
    o_snp_evt      = '0;
    o_snp_evt.addr = rx_snp_head.addr;
    o_snp_evt.node = rx_snp_head.src;
    o_snp_evt.id   = rx_snp_head.id;
    if (rx_snp_head.req_vld) begin
      o_snp_evt.aux_node = rx_snp_head.req_node;
      o_snp_evt.aux_id   = rx_snp_head.req_id;
    end
    case (rx_snp_head.op)
      OP_SNP_SHARED: begin
        o_snp_evt.code = EV_A_F_SNPS;
      end
      OP_SNP_FWD_SHARED: begin
        o_snp_evt.code = EV_A_F_SNPS;
        o_snp_evt.fwd  = 1'b1;
      end
      OP_SNP_UNIQUE: begin
        o_snp_evt.code = EV_A_F_SNPU;
      end
      OP_SNP_FWD_UNIQUE: begin
        o_snp_evt.code = EV_A_F_SNPU;
        o_snp_evt.fwd  = 1'b1;
      end
      default: begin
        o_snp_evt.code = EV_A_F_ERR;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Response decode
  // ---------------------------------------------------------------------------

  // Responses are routed by the tracker kind that the echoed ID names
  rw_trk_t  rsp_trk;
  rw_kind_e rsp_kind;
  logic     rsp_trk_ok;

  assign rsp_trk    = id_trk(rx_rsp_head.id);
  assign rsp_kind   = trk_kind(rsp_trk);
  assign rsp_trk_ok = (int'(rsp_trk) < N_TRK);

  always_comb begin
    o_rsp_evt          = '0;
    o_rsp_evt.trk_vld  = rsp_trk_ok;
    o_rsp_evt.trk      = rsp_trk;
    o_rsp_evt.node     = rx_rsp_head.src;
    o_rsp_evt.id       = rx_rsp_head.id;
    o_rsp_evt.aux_node = rx_rsp_head.src;
    o_rsp_evt.aux_id   = rx_rsp_head.dbid;
    o_rsp_evt.cst      = rx_rsp_head.cst;
    o_rsp_evt.dirty    = rx_rsp_head.dirty;
    o_rsp_evt.poison   = rx_rsp_head.poison;
    o_rsp_evt.fwd      = rx_rsp_head.fwded;
    o_rsp_evt.code     = EV_A_F_ERR;
    if (rsp_trk_ok) begin
      case (rx_rsp_head.op)
        OP_SNP_RSP: begin
          if (rsp_kind == KIND_OTRK || rsp_kind == KIND_SNP_IN) begin
            o_rsp_evt.code = EV_H_F_SNPRSP;
          end
        end
        OP_COMP_ACK: begin
          if (rsp_kind == KIND_OTRK) begin
            o_rsp_evt.code = EV_H_F_COMPACK;
          end
        end
        OP_COMP: begin
          if (rsp_kind == KIND_ITRK) begin
            o_rsp_evt.code = EV_A_F_COMP;
          end
        end
        OP_WR_GO: begin
          if (rsp_kind == KIND_ITRK) begin
            o_rsp_evt.code = EV_A_F_WRGO;
          end
        end
        default: begin
          o_rsp_evt.code = EV_A_F_ERR;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Data
  // ---------------------------------------------------------------------------

  rw_fab_rx_data u_rx_dat (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_vld     (i_rx_dat_vld),
    .i_dat     (i_rx_dat),
    .o_crd     (o_rx_dat_crd),
    .o_dbw_vld (o_dbw_vld),
    .o_dbw_slot(o_dbw_slot),
    .o_dbw_beat(o_dbw_beat),
    .o_dbw_data(o_dbw_data),
    .i_dbw_rdy (i_dbw_rdy),
    .o_vld     (o_dat_vld),
    .o_evt     (o_dat_evt),
    .i_pop     (i_dat_pop)
  );

  // ===========================================================================
  // Transmit
  // ===========================================================================

  localparam int Q_REQ = 0;
  localparam int Q_SNP = 1;
  localparam int Q_RSP = 2;
  localparam int Q_DAT = 3;

  rw_fab_req_t tx_req_msg;
  rw_fab_snp_t tx_snp_msg;
  rw_fab_rsp_t tx_rsp_msg;
  rw_fab_rsp_t tx_park_msg;
  logic        tx_req_alt_rdy;
  logic        tx_snp_alt_rdy;

  // ---------------------------------------------------------------------------
  // Message conversion
  // ---------------------------------------------------------------------------

  // A WriteBack of an owned line is the only request whose state is sent
  always_comb begin
    tx_req_msg       = '0;
    tx_req_msg.op    = i_oq_msg[Q_REQ].op;
    tx_req_msg.addr  = i_oq_msg[Q_REQ].addr;
    tx_req_msg.src   = i_node_id;
    tx_req_msg.id    = i_oq_msg[Q_REQ].id;
    tx_req_msg.owned = (i_oq_msg[Q_REQ].cst == CST_O);
  end

  always_comb begin
    tx_snp_msg          = '0;
    tx_snp_msg.op       = i_oq_msg[Q_SNP].op;
    tx_snp_msg.addr     = i_oq_msg[Q_SNP].addr;
    tx_snp_msg.src      = i_node_id;
    tx_snp_msg.id       = i_oq_msg[Q_SNP].id;
    tx_snp_msg.req_vld  = i_oq_msg[Q_SNP].req_vld;
    tx_snp_msg.req_node = i_oq_msg[Q_SNP].req_node;
    tx_snp_msg.req_id   = i_oq_msg[Q_SNP].req_id;
  end

  always_comb begin
    tx_rsp_msg        = '0;
    tx_rsp_msg.op     = i_oq_msg[Q_RSP].op;
    tx_rsp_msg.tgt    = i_oq_msg[Q_RSP].tgt;
    tx_rsp_msg.src    = i_node_id;
    tx_rsp_msg.id     = i_oq_msg[Q_RSP].id;
    tx_rsp_msg.dbid   = i_oq_msg[Q_RSP].dbid;
    tx_rsp_msg.cst    = i_oq_msg[Q_RSP].cst;
    tx_rsp_msg.dirty  = i_oq_msg[Q_RSP].dirty;
    tx_rsp_msg.poison = i_oq_msg[Q_RSP].poison;
    tx_rsp_msg.fwded  = i_oq_msg[Q_RSP].fwded;
  end

  always_comb begin
    tx_park_msg     = '0;
    tx_park_msg.op  = OP_COMP_ACK;
    tx_park_msg.tgt = i_park_node;
    tx_park_msg.src = i_node_id;
    tx_park_msg.id  = i_park_id;
    tx_park_msg.cst = CST_I;
  end

  // ---------------------------------------------------------------------------
  // Request, snoop and response channels
  // ---------------------------------------------------------------------------

  rw_fab_tx_chan #(
    .WIDTH(REQ_W),
    .CRD_W(FAB_CRD_W)
  ) u_tx_req (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_push    (i_oq_vld[Q_REQ]),
    .i_data    (tx_req_msg),
    .o_afull   (o_oq_afull[Q_REQ]),
    .i_alt_vld (1'b0),
    .i_alt_data('0),
    .o_alt_rdy (tx_req_alt_rdy),
    .o_vld     (o_tx_req_vld),
    .o_data    (o_tx_req),
    .i_crd     (i_tx_req_crd)
  );

  rw_fab_tx_chan #(
    .WIDTH(SNP_W),
    .CRD_W(FAB_CRD_W)
  ) u_tx_snp (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_push    (i_oq_vld[Q_SNP]),
    .i_data    (tx_snp_msg),
    .o_afull   (o_oq_afull[Q_SNP]),
    .i_alt_vld (1'b0),
    .i_alt_data('0),
    .o_alt_rdy (tx_snp_alt_rdy),
    .o_vld     (o_tx_snp_vld),
    .o_data    (o_tx_snp),
    .i_crd     (i_tx_snp_crd)
  );

  // The parked CompAck of a fast release joins the response channel here
  rw_fab_tx_chan #(
    .WIDTH(RSP_W),
    .CRD_W(FAB_CRD_W)
  ) u_tx_rsp (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_push    (i_oq_vld[Q_RSP]),
    .i_data    (tx_rsp_msg),
    .o_afull   (o_oq_afull[Q_RSP]),
    .i_alt_vld (i_park_vld),
    .i_alt_data(tx_park_msg),
    .o_alt_rdy (o_park_rdy),
    .o_vld     (o_tx_rsp_vld),
    .o_data    (o_tx_rsp),
    .i_crd     (i_tx_rsp_crd)
  );

  // ---------------------------------------------------------------------------
  // Data channel
  // ---------------------------------------------------------------------------

  typedef struct packed {
    rw_op_e   op;
    rw_node_t tgt;
    rw_node_t home;
    rw_fid_t  id;
    rw_fid_t  dbid;
    rw_cst_e  cst;
    logic     dirty;
    logic     poison;
  } dat_info_t;

  localparam int DAT_INFO_W = $bits(dat_info_t);
  localparam int DAT_CNT_W = $clog2(OUT_Q + 1);

  dat_info_t                   dat_in_info;
  dat_info_t                   dat_head_info;
  logic        [DAT_CNT_W-1:0] dat_count;
  logic                        dat_vld;
  logic                        dat_beat;
  rw_beat_t                    dat_data;
  logic                        dat_load;
  logic        [FAB_CRD_W-1:0] dat_crd_r;
  logic        [FAB_CRD_W-1:0] dat_crd_nxt;
  logic                        dat_out_vld_r;
  rw_fab_dat_t                 dat_out_r;

  always_comb begin
    dat_in_info        = '0;
    dat_in_info.op     = i_oq_msg[Q_DAT].op;
    dat_in_info.tgt    = i_oq_msg[Q_DAT].tgt;
    dat_in_info.home   = i_oq_msg[Q_DAT].req_vld ? i_oq_msg[Q_DAT].req_node : i_node_id;
    dat_in_info.id     = i_oq_msg[Q_DAT].id;
    dat_in_info.dbid   = i_oq_msg[Q_DAT].dbid;
    dat_in_info.cst    = i_oq_msg[Q_DAT].cst;
    dat_in_info.dirty  = i_oq_msg[Q_DAT].dirty;
    dat_in_info.poison = i_oq_msg[Q_DAT].poison;
  end

  rw_line_reader #(
    .DEPTH (OUT_Q),
    .INFO_W(DAT_INFO_W)
  ) u_tx_dat (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_push     (i_oq_vld[Q_DAT]),
    .i_slot     (i_oq_msg[Q_DAT].lslot),
    .i_free     (i_oq_msg[Q_DAT].free_after),
    .i_info     (dat_in_info),
    .o_count    (dat_count),
    .i_hold_last(1'b0),
    .o_dbr_vld  (o_dbr_vld),
    .o_dbr_slot (o_dbr_slot),
    .o_dbr_free (o_dbr_free),
    .i_dbr_gnt  (i_dbr_gnt),
    .i_dbr_dvld (i_dbr_dvld),
    .i_dbr_beat (i_dbr_beat),
    .i_dbr_data (i_dbr_data),
    .o_vld      (dat_vld),
    .o_beat     (dat_beat),
    .o_data     (dat_data),
    .o_info     (dat_head_info),
    .i_rdy      (dat_crd_r != '0)
  );

  assign o_oq_afull[Q_DAT] = (OUT_Q - int'(dat_count)) < OUT_Q_AFULL;
  assign dat_load          = dat_vld && (dat_crd_r != '0);

  always_comb begin
    dat_crd_nxt = dat_crd_r;
    case ({
      i_tx_dat_crd, dat_load
    })
      2'b10:   dat_crd_nxt = dat_crd_r + 1'b1;
      2'b01:   dat_crd_nxt = dat_crd_r - 1'b1;
      default: dat_crd_nxt = dat_crd_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dat_crd_r     <= '0;
      dat_out_vld_r <= 1'b0;
    end else begin
      dat_crd_r     <= dat_crd_nxt;
      dat_out_vld_r <= dat_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dat_load) begin
      dat_out_r.op     <= dat_head_info.op;
      dat_out_r.tgt    <= dat_head_info.tgt;
      dat_out_r.src    <= i_node_id;
      dat_out_r.home   <= dat_head_info.home;
      dat_out_r.id     <= dat_head_info.id;
      dat_out_r.dbid   <= dat_head_info.dbid;
      dat_out_r.cst    <= dat_head_info.cst;
      dat_out_r.dirty  <= dat_head_info.dirty;
      dat_out_r.poison <= dat_head_info.poison;
      dat_out_r.beat   <= dat_beat;
      dat_out_r.data   <= dat_data;
    end
  end

  assign o_tx_dat_vld = dat_out_vld_r;
  assign o_tx_dat     = dat_out_r;

  // The engine message format is shared by every queue, and each channel
  // carries only part of it. Receive counts are covered by the credits.
  logic unused_fields;
  assign unused_fields = ^{i_oq_msg, rx_rsp_head.tgt, rx_req_count, rx_snp_count,
                           rx_rsp_count, tx_req_alt_rdy, tx_snp_alt_rdy};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  rw_fid_t park_id_q;

  always_ff @(posedge i_clk) begin
    park_id_q <= i_park_id;
  end

  a_req_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_pop |-> o_req_vld);

  a_snp_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snp_pop |-> o_snp_vld);

  a_rsp_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_pop |-> o_rsp_vld);

  a_dat_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dat_load |-> (dat_crd_r != '0));

  a_dat_crd_no_wrap :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_tx_dat_crd |-> (dat_crd_r != '1) || dat_load
  );

  a_dat_queue_room :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_oq_vld[Q_DAT] |-> (int'(dat_count) < OUT_Q)
  );

  a_dat_has_data :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_oq_vld[Q_DAT] |-> i_oq_msg[Q_DAT].dat_vld
  );

  logic park_wait;

  assign park_wait = i_park_vld && !o_park_rdy;

  a_park_stable :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    park_wait |=> i_park_vld && (i_park_id == park_id_q)
  );
`endif

endmodule
