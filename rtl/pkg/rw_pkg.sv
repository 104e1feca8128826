// =============================================================================
// rw_pkg.sv
// Message formats, events and engine types
// =============================================================================

package rw_pkg;

  import rw_cfg_pkg::*;

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------

  localparam int ADDR_W    = 40;
  localparam int NODE_W    = 6;
  localparam int FID_W     = 20;
  localparam int BEAT_W    = 256;
  localparam int LINE_W    = 2 * BEAT_W;

  // Link fields are sized for the full set so that the flit format is fixed
  localparam int LTRK_W    = 9;
  localparam int LSLOT_W   = 8;
  localparam int LCRD_W    = 4;
  localparam int LHDR_W    = 80;
  localparam int LHDR_SLOTS = 3;
  localparam int FLIT_W    = 256;

  localparam int TAG_W     = ADDR_W - SF_SET_W;
  localparam int OWNER_W   = $clog2(N_ITRK);
  localparam int STATE_W   = 4;
  localparam int ECODE_W   = 6;
  localparam int TIDX_W    = STATE_W + ECODE_W;
  localparam int EPOCH_W   = 8;

  // Timeout window beyond L x E, per entry of a bank and for the last commit
  localparam int TO_ENTRY_CYCLES  = 191;
  localparam int TO_COMMIT_CYCLES = 19;

  typedef logic [ADDR_W-1:0]     rw_addr_t;
  typedef logic [NODE_W-1:0]     rw_node_t;
  typedef logic [FID_W-1:0]      rw_fid_t;
  typedef logic [BEAT_W-1:0]     rw_beat_t;
  typedef logic [TRK_IDX_W-1:0]  rw_trk_t;
  typedef logic [SLOT_IDX_W-1:0] rw_slot_t;
  typedef logic [SF_WAY_W-1:0]   rw_way_t;
  typedef logic [EPOCH_W-1:0]    rw_epoch_t;
  typedef logic [SF_SET_W-1:0]   rw_set_t;
  typedef logic [TAG_W-1:0]      rw_tag_t;
  typedef logic [STATE_W-1:0]    rw_state_t;
  typedef logic [TIDX_W-1:0]     rw_tidx_t;

  // ---------------------------------------------------------------------------
  // Cache line states
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    CST_I = 3'd0,
    CST_S = 3'd1,
    CST_E = 3'd2,
    CST_O = 3'd3,
    CST_M = 3'd4
  } rw_cst_e;

  // Filter way states
  typedef enum logic [1:0] {
    FST_I = 2'd0,
    FST_S = 2'd1,
    FST_O = 2'd2,
    FST_E = 2'd3
  } rw_fst_e;

  // ---------------------------------------------------------------------------
  // Opcodes
  // ---------------------------------------------------------------------------

  typedef enum logic [4:0] {
    OP_NOP            = 5'd0,
    // requests
    OP_RD_SHARED      = 5'd1,
    OP_RD_UNIQUE      = 5'd2,
    OP_CLEAN_UNIQUE   = 5'd3,
    OP_WRITE_BACK     = 5'd4,
    OP_EVICT          = 5'd5,
    // snoops
    OP_SNP_SHARED     = 5'd8,
    OP_SNP_UNIQUE     = 5'd9,
    OP_SNP_FWD_SHARED = 5'd10,
    OP_SNP_FWD_UNIQUE = 5'd11,
    OP_BACK_INV       = 5'd12,
    // responses
    OP_COMP           = 5'd16,
    OP_WR_GO          = 5'd17,
    OP_SNP_RSP        = 5'd18,
    OP_COMP_ACK       = 5'd19,
    OP_OWNED_LOCAL    = 5'd20,
    OP_STALE          = 5'd21,
    OP_ERR_RSP        = 5'd22,
    // data
    OP_COMP_DATA      = 5'd24,
    OP_SNP_RSP_DATA   = 5'd25,
    OP_WR_DATA        = 5'd26
  } rw_op_e;

  // ---------------------------------------------------------------------------
  // Fabric channels
  // ---------------------------------------------------------------------------

  typedef struct packed {
    rw_op_e   op;
    rw_addr_t addr;
    rw_node_t src;
    rw_fid_t  id;
    logic     owned;
  } rw_fab_req_t;

  typedef struct packed {
    rw_op_e   op;
    rw_addr_t addr;
    rw_node_t src;
    rw_fid_t  id;
    logic     req_vld;
    rw_node_t req_node;
    rw_fid_t  req_id;
  } rw_fab_snp_t;

  typedef struct packed {
    rw_op_e   op;
    rw_node_t tgt;
    rw_node_t src;
    rw_fid_t  id;
    rw_fid_t  dbid;
    rw_cst_e  cst;
    logic     dirty;
    logic     poison;
    logic     fwded;
  } rw_fab_rsp_t;

  typedef struct packed {
    rw_op_e   op;
    rw_node_t tgt;
    rw_node_t src;
    rw_node_t home;
    rw_fid_t  id;
    rw_fid_t  dbid;
    rw_cst_e  cst;
    logic     dirty;
    logic     poison;
    logic     beat;
    rw_beat_t data;
  } rw_fab_dat_t;

  // ---------------------------------------------------------------------------
  // Link flits
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    VC_REQ = 2'd0,
    VC_SNP = 2'd1,
    VC_RSP = 2'd2,
    VC_DAT = 2'd3
  } rw_vc_e;

  typedef struct packed {
    logic               vld;
    rw_vc_e             vc;
    rw_op_e             op;
    rw_addr_t           addr;
    logic [LTRK_W-1:0]  src_trk;
    logic [LTRK_W-1:0]  dst_trk;
    logic [LSLOT_W-1:0] slot;
    rw_cst_e            cst;
    logic               dirty;
    logic               poison;
    logic               nh;
  } rw_lhdr_t;

  // Credits returned for the reverse direction, one count per VC
  typedef logic [4*LCRD_W-1:0] rw_lcrd_t;

  typedef struct packed {
    rw_lcrd_t                crd;
    rw_lhdr_t [LHDR_SLOTS-1:0] hdr;
  } rw_hflit_t;

  typedef struct packed {
    logic [LSLOT_W-1:0] slot;
    logic               beat;
    logic               poison;
  } rw_dtag_t;

  // ---------------------------------------------------------------------------
  // Engine events
  // ---------------------------------------------------------------------------

  // Home-proxy side: local requests to peer-homed lines and peer snoops of
  // them. Agent-proxy side: peer requests to local lines and local snoops.
  // Agent-side request and snoop codes are bases that the filter state of the
  // line (rw_fst_e) is added to. The engine splits WrData by its state into
  // dirty (EV_H_F_WRDATA), owned and clean codes.
  typedef enum logic [ECODE_W-1:0] {
    EV_H_F_RDS        = 6'd0,
    EV_H_F_RDU        = 6'd1,
    EV_H_F_CLU        = 6'd2,
    EV_H_F_WB_M       = 6'd3,
    EV_H_F_WB_O       = 6'd4,
    EV_H_F_EVICT      = 6'd5,
    EV_H_L_SNPS       = 6'd6,
    EV_H_L_SNPU       = 6'd7,
    EV_H_L_BINV       = 6'd8,
    EV_H_L_COMPDATA   = 6'd9,
    EV_H_L_COMP       = 6'd10,
    EV_H_L_WRGO       = 6'd11,
    EV_H_L_OWNED      = 6'd12,
    EV_H_L_STALE      = 6'd13,
    EV_H_F_SNPRSP     = 6'd14,
    EV_H_F_SNPRSPDATA = 6'd15,
    EV_H_F_COMPACK    = 6'd16,
    EV_H_F_WRDATA     = 6'd17,
    EV_H_TIMEOUT      = 6'd18,
    EV_H_PEERLOST     = 6'd19,
    EV_H_RESEND       = 6'd20,
    EV_H_L_ERR        = 6'd21,
    EV_H_F_WRDATA_O   = 6'd22,
    EV_H_F_WRDATA_C   = 6'd23,
    EV_A_L_RDS        = 6'd24,
    EV_A_L_RDU        = 6'd28,
    EV_A_L_CLU        = 6'd32,
    EV_A_L_WB         = 6'd36,
    EV_A_L_EVICT      = 6'd40,
    EV_A_L_RDS_NH     = 6'd44,
    EV_A_L_RDU_NH     = 6'd45,
    EV_A_F_SNPS       = 6'd46,
    EV_A_F_SNPU       = 6'd50,
    EV_A_F_COMPDATA   = 6'd54,
    EV_A_F_COMP       = 6'd55,
    EV_A_F_WRGO       = 6'd56,
    EV_A_L_WRDATA     = 6'd57,
    EV_A_L_SNPRSP     = 6'd58,
    EV_A_L_SNPRSPDATA = 6'd59,
    EV_A_TIMEOUT      = 6'd60,
    EV_A_PEERLOST     = 6'd61,
    EV_A_RESEND       = 6'd62,
    EV_A_F_ERR        = 6'd63
  } rw_ecode_e;

  localparam rw_state_t ST_IDLE = 4'd0;

  // Event classes, in priority order at select
  typedef enum logic [1:0] {
    CLS_RSP = 2'd0,
    CLS_SNP = 2'd1,
    CLS_REQ = 2'd2
  } rw_cls_e;

  // Tracker kinds
  typedef enum logic [1:0] {
    KIND_OTRK    = 2'd0,
    KIND_ITRK    = 2'd1,
    KIND_SNP_OUT = 2'd2,
    KIND_SNP_IN  = 2'd3
  } rw_kind_e;

  // One event offered to the engine by a queue head or an internal source.
  // A new event carries its message; an event for an existing tracker names
  // it. A wake replays the message stored in the named tracker. A timeout
  // carries its age epoch in the low bits of id.
  typedef struct packed {
    rw_ecode_e          code;
    logic               wake;
    logic               trk_vld;
    rw_trk_t            trk;
    rw_addr_t           addr;
    rw_node_t           node;
    rw_fid_t            id;
    rw_node_t           aux_node;
    rw_fid_t            aux_id;
    logic [LTRK_W-1:0]  peer_trk;
    logic [LSLOT_W-1:0] peer_slot;
    rw_cst_e            cst;
    logic               dirty;
    logic               poison;
    logic               nh;
    logic               fwd;
  } rw_evt_t;

  // ---------------------------------------------------------------------------
  // Transition table entry
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    OQ_NONE    = 4'd0,
    OQ_FAB_REQ = 4'd1,
    OQ_FAB_SNP = 4'd2,
    OQ_FAB_RSP = 4'd3,
    OQ_FAB_DAT = 4'd4,
    OQ_LNK_REQ = 4'd5,
    OQ_LNK_SNP = 4'd6,
    OQ_LNK_RSP = 4'd7,
    OQ_LNK_DAT = 4'd8
  } rw_oq_e;

  localparam int N_OQ = 8;

  // State written into a message: from the event, a constant, the tracker's
  // stored state, or poisoned
  typedef enum logic [2:0] {
    MST_EVT  = 3'd0,
    MST_I    = 3'd1,
    MST_S    = 3'd2,
    MST_E    = 3'd3,
    MST_O    = 3'd4,
    MST_M    = 3'd5,
    MST_TRK  = 3'd6,
    MST_PSN  = 3'd7
  } rw_mst_e;

  typedef struct packed {
    rw_oq_e     dst;
    rw_op_e     op;
    rw_mst_e    st;
    logic [1:0] var_;
  } rw_tmsg_t;

  // Filter operations. SF_SET_EV records the event's state and SF_SET_TRK
  // the grant state saved in the tracker.
  typedef enum logic [3:0] {
    SF_NONE    = 4'd0,
    SF_ALLOC   = 4'd1,
    SF_SET_I   = 4'd2,
    SF_SET_S   = 4'd3,
    SF_SET_O   = 4'd4,
    SF_SET_E   = 4'd5,
    SF_SET_EV  = 4'd6,
    SF_VICDONE = 4'd7,
    SF_SET_TRK = 4'd8
  } rw_sfop_e;

  typedef enum logic [1:0] {
    SLOT_NONE  = 2'd0,
    SLOT_KEEP  = 2'd1,
    SLOT_FREE  = 2'd2,
    SLOT_VFREE = 2'd3
  } rw_slotop_e;

  typedef enum logic [1:0] {
    FREL_NONE   = 2'd0,
    FREL_ON_ACK = 2'd1,
    FREL_ON_TX  = 2'd2,
    FREL_ACK_TX = 2'd3
  } rw_frel_e;

  typedef struct packed {
    logic       vld;
    rw_state_t  nxt;
    rw_state_t  nxt_vic;
    rw_tmsg_t   msg0;
    rw_tmsg_t   msg1;
    rw_sfop_e   sf_op;
    logic       sf_pin;
    logic       t_alloc;
    logic       t_free;
    logic       t_wait;
    logic       t_park;
    logic       t_hold;
    rw_slotop_e slot_op;
    rw_frel_e   frel;
    logic       resend;
    logic       wake;
    logic       save;
    logic [3:0] err;
    logic [5:0] rsvd;
  } rw_tent_t;

  // ---------------------------------------------------------------------------
  // Tracker entry (register-file part)
  // ---------------------------------------------------------------------------

  // vshared marks a pending victim that the filter showed shared and whose
  // back-invalidation answer has not been taken, and vpoison victim data
  // that the peer's answer sent poisoned
  typedef struct packed {
    rw_addr_t           addr;
    rw_ecode_e          code;
    rw_node_t           req_node;
    rw_fid_t            req_id;
    rw_node_t           aux_node;
    rw_fid_t            aux_id;
    logic [LTRK_W-1:0]  peer_trk;
    logic [LSLOT_W-1:0] peer_slot;
    rw_slot_t           slot;
    rw_slot_t           vslot;
    rw_way_t            way;
    rw_tag_t            vtag;
    logic               vshared;
    logic               vpoison;
    rw_cst_e            cst;
    logic               dirty;
    logic               poison;
    logic               nh;
    logic               fwd;
  } rw_trk_ent_t;

  // ---------------------------------------------------------------------------
  // Filter way
  // ---------------------------------------------------------------------------

  typedef struct packed {
    rw_tag_t             tag;
    rw_fst_e             st;
    logic                pin;
    logic                pend;
    logic [OWNER_W-1:0]  owner;
  } rw_sfway_t;

  // ---------------------------------------------------------------------------
  // Outgoing message, engine to the output queues
  // ---------------------------------------------------------------------------

  typedef struct packed {
    rw_oq_e             dst;
    rw_op_e             op;
    rw_addr_t           addr;
    rw_node_t           tgt;
    rw_fid_t            id;
    rw_fid_t            dbid;
    logic               req_vld;
    rw_node_t           req_node;
    rw_fid_t            req_id;
    rw_cst_e            cst;
    logic               dirty;
    logic               poison;
    logic               fwded;
    logic               nh;
    logic [LTRK_W-1:0]  src_trk;
    logic [LTRK_W-1:0]  dst_trk;
    logic [LSLOT_W-1:0] rslot;
    rw_slot_t           lslot;
    logic               dat_vld;
    logic               free_after;
    logic               rel_vld;
    logic               rel_keep;
    rw_trk_t            rel_trk;
    logic               park_vld;
    rw_node_t           park_node;
    rw_fid_t            park_id;
  } rw_omsg_t;

  // Fast release, from the fabric CompAck decode or the link transmitter
  // keep sends the parked CompAck alone and leaves the tracker as it is
  typedef struct packed {
    rw_trk_t  trk;
    logic     keep;
    logic     park_vld;
    rw_node_t park_node;
    rw_fid_t  park_id;
  } rw_rel_t;

  // ---------------------------------------------------------------------------
  // Trace record, verification build only
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [31:0] seq;
    rw_trk_t     trk;
    rw_trk_t     holder;
    logic        holder_vld;
    rw_tidx_t    tidx;
    rw_tent_t    tent;
    rw_addr_t    addr;
    logic        sf_wr;
    rw_set_t     sf_set;
    rw_way_t     sf_way;
    logic        sf_old_vld;
    rw_sfway_t   sf_old;
    rw_sfway_t   sf_new;
    logic        trk_alloc;
    logic        trk_free;
    logic        slot_alloc;
    rw_slot_t    slot;
    logic        slot_free;
    rw_slot_t    slot_freed;
    logic        vslot_alloc;
    rw_slot_t    vslot;
    logic        vslot_free;
    rw_slot_t    vslot_freed;
    logic        frel;
    logic        bad_row;
    logic        rel_vld;
    rw_trk_t     rel_trk;
    logic        rel_slot_free;
    rw_slot_t    rel_slot;
    logic        rel_vslot_free;
    rw_slot_t    rel_vslot;
  } rw_trc_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // Fabric ID used by the bridge: its own slot and tracker, echoed by the fabric
  function automatic rw_fid_t bridge_id(rw_slot_t slot, rw_trk_t trk);
    bridge_id = rw_fid_t'({slot, trk});
  endfunction

  function automatic rw_trk_t id_trk(rw_fid_t id);
    id_trk = id[TRK_IDX_W-1:0];
  endfunction

  function automatic rw_slot_t id_slot(rw_fid_t id);
    id_slot = id[TRK_IDX_W+:SLOT_IDX_W];
  endfunction

  function automatic rw_kind_e trk_kind(rw_trk_t trk);
    if (int'(trk) < ITRK_BASE) begin
      trk_kind = KIND_OTRK;
    end else if (int'(trk) < SNP_OUT_BASE) begin
      trk_kind = KIND_ITRK;
    end else if (int'(trk) < SNP_IN_BASE) begin
      trk_kind = KIND_SNP_OUT;
    end else begin
      trk_kind = KIND_SNP_IN;
    end
  endfunction

  function automatic rw_set_t addr_set(rw_addr_t addr);
    addr_set = addr[SF_SET_W-1:0];
  endfunction

  function automatic rw_tag_t addr_tag(rw_addr_t addr);
    addr_tag = addr[ADDR_W-1:SF_SET_W];
  endfunction

endpackage
