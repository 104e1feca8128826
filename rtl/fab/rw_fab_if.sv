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

  // Every message is decoded into its event fields before it is queued, so
  // the engine reads its events straight from the head registers

  typedef struct packed {
    rw_ecode_e code;
    rw_addr_t  addr;
    rw_node_t  src;
    rw_fid_t   id;
  } rx_req_t;

  typedef struct packed {
    rw_ecode_e code;
    logic      fwd;
    rw_addr_t  addr;
    rw_node_t  src;
    rw_fid_t   id;
    rw_node_t  req_node;
    rw_fid_t   req_id;
  } rx_snp_t;

  typedef struct packed {
    rw_ecode_e code;
    logic      trk_ok;
    rw_node_t  src;
    rw_fid_t   id;
    rw_fid_t   dbid;
    rw_cst_e   cst;
    logic      dirty;
    logic      poison;
    logic      fwded;
  } rx_rsp_t;

  localparam int RX_REQ_W = $bits(rx_req_t);
  localparam int RX_SNP_W = $bits(rx_snp_t);
  localparam int RX_RSP_W = $bits(rx_rsp_t);

  rx_req_t                           req_in;
  rx_req_t                           req_head;
  rx_snp_t                           snp_in;
  rx_snp_t                           snp_head;
  rx_rsp_t                           rsp_in;
  rx_rsp_t                           rsp_head;
  logic    [$clog2(FAB_REQ_Q+1)-1:0] req_count;
  logic    [$clog2(FAB_SNP_Q+1)-1:0] snp_count;
  logic    [$clog2(FAB_RSP_Q+1)-1:0] rsp_count;

  // ---------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------

  always_comb begin
    req_in      = '0;
    req_in.addr = i_rx_req.addr;
    req_in.src  = i_rx_req.src;
    req_in.id   = i_rx_req.id;
    case (i_rx_req.op)
      OP_RD_SHARED:    req_in.code = EV_H_F_RDS;
      OP_RD_UNIQUE:    req_in.code = EV_H_F_RDU;
      OP_CLEAN_UNIQUE: req_in.code = EV_H_F_CLU;
      OP_WRITE_BACK:   req_in.code = i_rx_req.owned ? EV_H_F_WB_O : EV_H_F_WB_M;
      OP_EVICT:        req_in.code = EV_H_F_EVICT;
      default:         req_in.code = EV_A_F_ERR;
    endcase
  end

  rw_head_fifo #(
    .DEPTH(FAB_REQ_Q),
    .WIDTH(RX_REQ_W)
  ) u_rx_req_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_rx_req_vld),
    .i_data (req_in),
    .i_pop  (i_req_pop),
    .o_vld  (o_req_vld),
    .o_data (req_head),
    .o_count(req_count)
  );

  rw_port_credit #(
    .DEPTH(FAB_REQ_Q)
  ) u_rx_req_crd (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_free (i_req_pop),
    .o_crd  (o_rx_req_crd)
  );

  always_comb begin
    o_req_evt      = '0;
    o_req_evt.code = req_head.code;
    o_req_evt.addr = req_head.addr;
    o_req_evt.node = req_head.src;
    o_req_evt.id   = req_head.id;
  end

  // ---------------------------------------------------------------------------
  // Snoop
  // ---------------------------------------------------------------------------

  always_comb begin
    snp_in      = '0;
    snp_in.addr = i_rx_snp.addr;
    snp_in.src  = i_rx_snp.src;
    snp_in.id   = i_rx_snp.id;
    if (i_rx_snp.req_vld) begin
      snp_in.req_node = i_rx_snp.req_node;
      snp_in.req_id   = i_rx_snp.req_id;
    end
    case (i_rx_snp.op)
      OP_SNP_SHARED: begin
        snp_in.code = EV_A_F_SNPS;
      end
      OP_SNP_FWD_SHARED: begin
        snp_in.code = EV_A_F_SNPS;
        snp_in.fwd  = 1'b1;
      end
      OP_SNP_UNIQUE: begin
        snp_in.code = EV_A_F_SNPU;
      end
      OP_SNP_FWD_UNIQUE: begin
        snp_in.code = EV_A_F_SNPU;
        snp_in.fwd  = 1'b1;
      end
      default: begin
        snp_in.code = EV_A_F_ERR;
      end
    endcase
  end

  rw_head_fifo #(
    .DEPTH(FAB_SNP_Q),
    .WIDTH(RX_SNP_W)
  ) u_rx_snp_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_rx_snp_vld),
    .i_data (snp_in),
    .i_pop  (i_snp_pop),
    .o_vld  (o_snp_vld),
    .o_data (snp_head),
    .o_count(snp_count)
  );

  rw_port_credit #(
    .DEPTH(FAB_SNP_Q)
  ) u_rx_snp_crd (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_free (i_snp_pop),
    .o_crd  (o_rx_snp_crd)
  );

  always_comb begin
    o_snp_evt          = '0;
    o_snp_evt.code     = snp_head.code;
    o_snp_evt.fwd      = snp_head.fwd;
    o_snp_evt.addr     = snp_head.addr;
    o_snp_evt.node     = snp_head.src;
    o_snp_evt.id       = snp_head.id;
    o_snp_evt.aux_node = snp_head.req_node;
    o_snp_evt.aux_id   = snp_head.req_id;
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------

  // Responses are routed by the tracker kind that the echoed ID names
  rw_trk_t  rsp_trk;
  rw_kind_e rsp_kind;
  logic     rsp_drop;
  logic     rsp_push;

  assign rsp_trk  = id_trk(i_rx_rsp.id);
  assign rsp_kind = trk_kind(rsp_trk);

  always_comb begin
    rsp_in        = '0;
    rsp_in.trk_ok = (int'(rsp_trk) < N_TRK);
    rsp_in.src    = i_rx_rsp.src;
    rsp_in.id     = i_rx_rsp.id;
    rsp_in.dbid   = i_rx_rsp.dbid;
    rsp_in.cst    = i_rx_rsp.cst;
    rsp_in.dirty  = i_rx_rsp.dirty;
    rsp_in.poison = i_rx_rsp.poison;
    rsp_in.fwded  = i_rx_rsp.fwded;
    rsp_in.code   = EV_A_F_ERR;
    if (rsp_in.trk_ok) begin
      case (i_rx_rsp.op)
        OP_SNP_RSP: begin
          if (rsp_kind == KIND_OTRK || rsp_kind == KIND_SNP_IN) begin
            rsp_in.code = EV_H_F_SNPRSP;
          end
        end
        OP_COMP_ACK: begin
          if (rsp_kind == KIND_OTRK) begin
            rsp_in.code = EV_H_F_COMPACK;
          end
        end
        OP_COMP: begin
          if (rsp_kind == KIND_ITRK) begin
            rsp_in.code = EV_A_F_COMP;
          end
        end
        OP_WR_GO: begin
          if (rsp_kind == KIND_ITRK) begin
            rsp_in.code = EV_A_F_WRGO;
          end
        end
        default: begin
          rsp_in.code = EV_A_F_ERR;
        end
      endcase
    end
  end

  // A combined SnpRsp with dirty set is dropped at capture and its credit
  // returned, because the SnpRspData that follows carries the same state
  assign rsp_drop = i_rx_rsp_vld && (i_rx_rsp.op == OP_SNP_RSP) && i_rx_rsp.dirty;
  assign rsp_push = i_rx_rsp_vld && !rsp_drop;

  rw_head_fifo #(
    .DEPTH(FAB_RSP_Q),
    .WIDTH(RX_RSP_W)
  ) u_rx_rsp_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (rsp_push),
    .i_data (rsp_in),
    .i_pop  (i_rsp_pop),
    .o_vld  (o_rsp_vld),
    .o_data (rsp_head),
    .o_count(rsp_count)
  );

  rw_port_credit #(
    .DEPTH (FAB_RSP_Q),
    .FREE_W(2)
  ) u_rx_rsp_crd (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_free (2'(i_rsp_pop) + 2'(rsp_drop)),
    .o_crd  (o_rx_rsp_crd)
  );

  always_comb begin
    o_rsp_evt          = '0;
    o_rsp_evt.code     = rsp_head.code;
    o_rsp_evt.trk_vld  = rsp_head.trk_ok;
    o_rsp_evt.trk      = id_trk(rsp_head.id);
    o_rsp_evt.node     = rsp_head.src;
    o_rsp_evt.id       = rsp_head.id;
    o_rsp_evt.aux_node = rsp_head.src;
    o_rsp_evt.aux_id   = rsp_head.dbid;
    o_rsp_evt.cst      = rsp_head.cst;
    o_rsp_evt.dirty    = rsp_head.dirty;
    o_rsp_evt.poison   = rsp_head.poison;
    o_rsp_evt.fwd      = rsp_head.fwded;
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

  // The node ID is added at the port and never queued. The bridge's own IDs
  // are kept without the zero bits above the slot.
  localparam int BID_W = TRK_IDX_W + SLOT_IDX_W;

  typedef logic [BID_W-1:0] bid_t;

  typedef struct packed {
    rw_op_e   op;
    rw_addr_t addr;
    bid_t     id;
    logic     owned;
  } tx_req_t;

  typedef struct packed {
    rw_op_e   op;
    rw_addr_t addr;
    bid_t     id;
    logic     req_vld;
    rw_node_t req_node;
    rw_fid_t  req_id;
  } tx_snp_t;

  typedef struct packed {
    rw_op_e   op;
    rw_node_t tgt;
    rw_fid_t  id;
    bid_t     dbid;
    rw_cst_e  cst;
    logic     dirty;
    logic     poison;
    logic     fwded;
  } tx_rsp_t;

  typedef struct packed {
    rw_op_e   op;
    rw_node_t tgt;
    rw_node_t home;
    rw_fid_t  id;
    rw_fid_t  dbid;
    rw_cst_e  cst;
    logic     dirty;
    logic     poison;
  } tx_dat_t;

  localparam int TX_REQ_W = $bits(tx_req_t);
  localparam int TX_SNP_W = $bits(tx_snp_t);
  localparam int TX_RSP_W = $bits(tx_rsp_t);
  localparam int TX_DAT_W = $bits(tx_dat_t);

  tx_req_t req_msg;
  tx_req_t req_out;
  tx_snp_t snp_msg;
  tx_snp_t snp_out;
  tx_rsp_t rsp_msg;
  tx_rsp_t rsp_out;
  tx_rsp_t park_msg;
  tx_dat_t dat_msg;
  tx_dat_t dat_out;

  // ---------------------------------------------------------------------------
  // Message conversion
  // ---------------------------------------------------------------------------

  // A WriteBack of an owned line is the only request whose state is sent
  always_comb begin
    req_msg       = '0;
    req_msg.op    = i_oq_msg[Q_REQ].op;
    req_msg.addr  = i_oq_msg[Q_REQ].addr;
    req_msg.id    = bid_t'(i_oq_msg[Q_REQ].id);
    req_msg.owned = (i_oq_msg[Q_REQ].cst == CST_O);
  end

  always_comb begin
    snp_msg          = '0;
    snp_msg.op       = i_oq_msg[Q_SNP].op;
    snp_msg.addr     = i_oq_msg[Q_SNP].addr;
    snp_msg.id       = bid_t'(i_oq_msg[Q_SNP].id);
    snp_msg.req_vld  = i_oq_msg[Q_SNP].req_vld;
    snp_msg.req_node = i_oq_msg[Q_SNP].req_node;
    snp_msg.req_id   = i_oq_msg[Q_SNP].req_id;
  end

  always_comb begin
    rsp_msg        = '0;
    rsp_msg.op     = i_oq_msg[Q_RSP].op;
    rsp_msg.tgt    = i_oq_msg[Q_RSP].tgt;
    rsp_msg.id     = i_oq_msg[Q_RSP].id;
    rsp_msg.dbid   = bid_t'(i_oq_msg[Q_RSP].dbid);
    rsp_msg.cst    = i_oq_msg[Q_RSP].cst;
    rsp_msg.dirty  = i_oq_msg[Q_RSP].dirty;
    rsp_msg.poison = i_oq_msg[Q_RSP].poison;
    rsp_msg.fwded  = i_oq_msg[Q_RSP].fwded;
  end

  always_comb begin
    park_msg     = '0;
    park_msg.op  = OP_COMP_ACK;
    park_msg.tgt = i_park_node;
    park_msg.id  = i_park_id;
    park_msg.cst = CST_I;
  end

  always_comb begin
    dat_msg        = '0;
    dat_msg.op     = i_oq_msg[Q_DAT].op;
    dat_msg.tgt    = i_oq_msg[Q_DAT].tgt;
    dat_msg.home   = i_oq_msg[Q_DAT].req_vld ? i_oq_msg[Q_DAT].req_node : i_node_id;
    dat_msg.id     = i_oq_msg[Q_DAT].id;
    dat_msg.dbid   = i_oq_msg[Q_DAT].dbid;
    dat_msg.cst    = i_oq_msg[Q_DAT].cst;
    dat_msg.dirty  = i_oq_msg[Q_DAT].dirty;
    dat_msg.poison = i_oq_msg[Q_DAT].poison;
  end

  // ---------------------------------------------------------------------------
  // Request, snoop and response channels
  // ---------------------------------------------------------------------------

  rw_fab_tx_queue #(
    .WIDTH(TX_REQ_W),
    .CRD_W(FAB_CRD_W)
  ) u_tx_req (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_oq_vld[Q_REQ]),
    .i_data (req_msg),
    .o_afull(o_oq_afull[Q_REQ]),
    .o_vld  (o_tx_req_vld),
    .o_data (req_out),
    .i_crd  (i_tx_req_crd)
  );

  rw_fab_tx_queue #(
    .WIDTH(TX_SNP_W),
    .CRD_W(FAB_CRD_W)
  ) u_tx_snp (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_oq_vld[Q_SNP]),
    .i_data (snp_msg),
    .o_afull(o_oq_afull[Q_SNP]),
    .o_vld  (o_tx_snp_vld),
    .o_data (snp_out),
    .i_crd  (i_tx_snp_crd)
  );

  // The parked CompAck of a fast release joins the response channel here
  rw_fab_tx_chan #(
    .WIDTH(TX_RSP_W),
    .CRD_W(FAB_CRD_W)
  ) u_tx_rsp (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_push    (i_oq_vld[Q_RSP]),
    .i_data    (rsp_msg),
    .o_afull   (o_oq_afull[Q_RSP]),
    .i_alt_vld (i_park_vld),
    .i_alt_data(park_msg),
    .o_alt_rdy (o_park_rdy),
    .o_vld     (o_tx_rsp_vld),
    .o_data    (rsp_out),
    .i_crd     (i_tx_rsp_crd)
  );

  always_comb begin
    o_tx_req       = '0;
    o_tx_req.op    = req_out.op;
    o_tx_req.addr  = req_out.addr;
    o_tx_req.src   = i_node_id;
    o_tx_req.id    = rw_fid_t'(req_out.id);
    o_tx_req.owned = req_out.owned;
  end

  always_comb begin
    o_tx_snp          = '0;
    o_tx_snp.op       = snp_out.op;
    o_tx_snp.addr     = snp_out.addr;
    o_tx_snp.src      = i_node_id;
    o_tx_snp.id       = rw_fid_t'(snp_out.id);
    o_tx_snp.req_vld  = snp_out.req_vld;
    o_tx_snp.req_node = snp_out.req_node;
    o_tx_snp.req_id   = snp_out.req_id;
  end

  always_comb begin
    o_tx_rsp        = '0;
    o_tx_rsp.op     = rsp_out.op;
    o_tx_rsp.tgt    = rsp_out.tgt;
    o_tx_rsp.src    = i_node_id;
    o_tx_rsp.id     = rsp_out.id;
    o_tx_rsp.dbid   = rw_fid_t'(rsp_out.dbid);
    o_tx_rsp.cst    = rsp_out.cst;
    o_tx_rsp.dirty  = rsp_out.dirty;
    o_tx_rsp.poison = rsp_out.poison;
    o_tx_rsp.fwded  = rsp_out.fwded;
  end

  // ---------------------------------------------------------------------------
  // Data channel
  // ---------------------------------------------------------------------------

  logic     dat_beat;
  rw_beat_t dat_data;

  rw_fab_tx_data #(
    .INFO_W(TX_DAT_W),
    .CRD_W (FAB_CRD_W)
  ) u_tx_dat (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_push    (i_oq_vld[Q_DAT]),
    .i_slot    (i_oq_msg[Q_DAT].lslot),
    .i_free    (i_oq_msg[Q_DAT].free_after),
    .i_info    (dat_msg),
    .o_afull   (o_oq_afull[Q_DAT]),
    .o_dbr_vld (o_dbr_vld),
    .o_dbr_slot(o_dbr_slot),
    .o_dbr_free(o_dbr_free),
    .i_dbr_gnt (i_dbr_gnt),
    .i_dbr_dvld(i_dbr_dvld),
    .i_dbr_beat(i_dbr_beat),
    .i_dbr_data(i_dbr_data),
    .o_vld     (o_tx_dat_vld),
    .o_info    (dat_out),
    .o_beat    (dat_beat),
    .o_data    (dat_data),
    .i_crd     (i_tx_dat_crd)
  );

  always_comb begin
    o_tx_dat        = '0;
    o_tx_dat.op     = dat_out.op;
    o_tx_dat.tgt    = dat_out.tgt;
    o_tx_dat.src    = i_node_id;
    o_tx_dat.home   = dat_out.home;
    o_tx_dat.id     = dat_out.id;
    o_tx_dat.dbid   = dat_out.dbid;
    o_tx_dat.cst    = dat_out.cst;
    o_tx_dat.dirty  = dat_out.dirty;
    o_tx_dat.poison = dat_out.poison;
    o_tx_dat.beat   = dat_beat;
    o_tx_dat.data   = dat_data;
  end

  // The engine message format is shared by every queue, and each channel
  // carries only part of it. Receive counts are covered by the credits.
  logic unused_fields;
  assign unused_fields = ^{i_oq_msg, i_rx_rsp.tgt, req_count, snp_count, rsp_count};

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

  a_bridge_ids :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (!i_oq_vld[Q_REQ] || (i_oq_msg[Q_REQ].id[FID_W-1:BID_W] == '0))
    && (!i_oq_vld[Q_SNP] || (i_oq_msg[Q_SNP].id[FID_W-1:BID_W] == '0))
    && (!i_oq_vld[Q_RSP] || (i_oq_msg[Q_RSP].dbid[FID_W-1:BID_W] == '0))
  );

  a_dat_has_data :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_oq_vld[Q_DAT] |-> i_oq_msg[Q_DAT].dat_vld
  );

  // The fabric sends only on credits it was granted
  a_req_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_req_vld |-> int'(req_count) < FAB_REQ_Q || i_req_pop);

  a_snp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_snp_vld |-> int'(snp_count) < FAB_SNP_Q || i_snp_pop);

  logic park_wait;

  assign park_wait = i_park_vld && !o_park_rdy;

  a_park_stable :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    park_wait |=> i_park_vld && (i_park_id == park_id_q)
  );
`endif

endmodule
