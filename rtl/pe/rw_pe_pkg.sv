// =============================================================================
// rw_pe_pkg.sv
// Protocol engine stage records and constants
// =============================================================================

package rw_pe_pkg;

  import rw_cfg_pkg::*;
  import rw_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int STARVE_LIMIT = 8;
  localparam int STARVE_W = 4;
  localparam int N_SRC = 14;
  localparam int N_KIND = 4;

  // Error code logged for a row that is not valid
  localparam logic [3:0] ERR_BAD_ROW = 4'hF;

  // Slot field value of a tracker that holds no slot there
  localparam rw_slot_t NO_SLOT = '1;

  // Queues a response-class event can reach (index is rw_oq_e minus one)
  localparam logic [N_OQ-1:0] OQ_RSP_REACH = 8'b1100_1110;

  // Queues a snoop can reach, all but the two request queues
  localparam logic [N_OQ-1:0] OQ_SNP_REACH = 8'b1110_1110;

  localparam int OQ_IDX_LNK_SNP = 5;

  // ---------------------------------------------------------------------------
  // Event sources
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    SRC_FAB_REQ  = 4'd0,
    SRC_FAB_SNP  = 4'd1,
    SRC_FAB_RSP  = 4'd2,
    SRC_FAB_DAT  = 4'd3,
    SRC_LNK_REQ  = 4'd4,
    SRC_LNK_SNP  = 4'd5,
    SRC_LNK_RSP  = 4'd6,
    SRC_LNK_DAT  = 4'd7,
    SRC_WAKE_SNP = 4'd8,
    SRC_WAKE_REQ = 4'd9,
    SRC_OTRK_TO  = 4'd10,
    SRC_ITRK_TO  = 4'd11,
    SRC_OTRK_PL  = 4'd12,
    SRC_ITRK_PL  = 4'd13
  } rw_pe_src_e;

  // Cases decided by hardware in lookup
  typedef enum logic [2:0] {
    HW_NONE   = 3'd0,
    HW_PARK   = 3'd1,
    HW_RESEND = 3'd2,
    HW_PLOST  = 3'd3,
    HW_WAIT   = 3'd4
  } rw_pe_hw_e;

  // ---------------------------------------------------------------------------
  // Stage records
  // ---------------------------------------------------------------------------

  // Event taken by select
  typedef struct packed {
    rw_pe_src_e src;
    rw_cls_e    cls;
    logic       is_new;
    rw_kind_e   kind;
    rw_trk_t    trk;
    logic       resend;
    logic       moved;
    rw_slot_t   slot0;
    rw_slot_t   slot1;
    rw_evt_t    evt;
  } rw_pe_sel_t;

  // Event leaving lookup, with everything read for it
  typedef struct packed {
    rw_pe_src_e  src;
    logic        is_new;
    rw_kind_e    kind;
    rw_trk_t     trk;
    rw_slot_t    slot0;
    rw_slot_t    slot1;
    rw_evt_t     evt;
    logic        replay;
    logic        agent;
    rw_addr_t    line;
    rw_trk_ent_t ent;
    rw_tidx_t    tidx;
    logic        holder_vld;
    rw_trk_t     holder;
    logic        holder_line;
    logic        sf_vld;
    logic        sf_hit;
    rw_way_t     sf_hit_way;
    rw_sfway_t   sf_hit_ent;
    logic        sf_alloc_ok;
    rw_way_t     sf_alloc_way;
    logic        sf_alloc_vic;
    rw_sfway_t   sf_alloc_ent;
    rw_pe_hw_e   hw;
    rw_trk_t     hw_on;
    logic        hw_line;
    logic        hw_run;
    logic        claim;
    logic        hent_vld;
    rw_trk_ent_t hent;
  } rw_pe_lkp_t;

  // Code part of the table index and hardware case of a lookup, for one
  // filter outcome
  typedef struct packed {
    rw_fst_e   fst;
    logic      pend_key;
    logic      absent_snp;
    rw_ecode_e key_code;
    logic      plost;
    logic      holder_woke;
    logic      woke_past;
    logic      claim;
    logic      claim_key;
    logic      holder_vld;
    rw_pe_hw_e hw;
    rw_trk_t   hw_on;
    logic      hw_line;
    logic      hw_run;
  } rw_pe_key_t;

  // Interlock view of one stage
  typedef struct packed {
    logic     vld;
    logic     trk_vld;
    rw_trk_t  trk;
    rw_addr_t line;
    logic     agent;
    logic     holder_vld;
    rw_trk_t  holder;
  } rw_pe_tag_t;

  // Everything commit writes
  typedef struct packed {
    rw_trk_t        trk;
    rw_addr_t       line;
    logic           agent;
    logic           trk_vld;
    logic           m0_vld;
    rw_omsg_t       m0;
    logic           m1_vld;
    rw_omsg_t       m1;
    logic           bi_vld;
    rw_omsg_t       bi;
    logic           trk_wr;
    rw_trk_t        wr_trk;
    rw_trk_ent_t    ent;
    logic           st_vld;
    rw_trk_t        st_trk;
    rw_state_t      st_state;
    rw_frel_e       st_frel;
    logic           arr_clr;
    logic           trk_free;
    logic           trk_ret;
    logic           cfl_vld;
    logic           cfl_ins;
    logic           cfl_ins_holder;
    logic           cfl_wait;
    logic           cfl_park;
    logic           cfl_park_line;
    logic           cfl_park_run;
    logic           cfl_lock;
    logic           cfl_claim;
    rw_trk_t        cfl_on;
    logic           cfl_rel;
    logic           cfl_wkp;
    logic           cfl_resend;
    logic           cfl_moved;
    logic           sf_wr;
    rw_way_t        sf_way;
    rw_sfway_t      sf_new;
    logic [1:0]     slot_free;
    rw_slot_t [1:0] slot_free_id;
    logic           err_vld;
    logic [3:0]     err_code;
    rw_tidx_t       tidx;
    logic           holder_vld;
    rw_trk_t        holder;
  } rw_pe_cmt_t;

`ifdef RW_TRACE
  // What the trace record adds to a commit
  typedef struct packed {
    rw_tent_t       tent;
    logic           sf_old_vld;
    rw_sfway_t      sf_old;
    logic           slot_alloc;
    rw_slot_t       slot;
    logic           slot_row_free;
    rw_slot_t       slot_freed;
    logic           vslot_alloc;
    rw_slot_t       vslot;
    logic           vslot_row_free;
    rw_slot_t       vslot_freed;
    logic           bad_row;
  } rw_pe_trc_t;
`endif

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic logic src_is_new(rw_pe_src_e src);
    src_is_new = (src == SRC_FAB_REQ) || (src == SRC_FAB_SNP) ||
                 (src == SRC_LNK_REQ) || (src == SRC_LNK_SNP);
  endfunction

  function automatic logic src_is_timeout(rw_pe_src_e src);
    src_is_timeout = (src == SRC_OTRK_TO) || (src == SRC_ITRK_TO);
  endfunction

  function automatic logic kind_is_agent(rw_kind_e kind);
    kind_is_agent = (kind == KIND_ITRK) || (kind == KIND_SNP_OUT);
  endfunction

  // The error code of either side, taken by an undefined opcode or a misfit
  function automatic logic code_is_err(rw_ecode_e code);
    code_is_err = (code == EV_H_L_ERR) || (code == EV_A_F_ERR);
  endfunction

  function automatic logic kind_is_snoop(rw_kind_e kind);
    kind_is_snoop = (kind == KIND_SNP_OUT) || (kind == KIND_SNP_IN);
  endfunction

  // Tracker banks: the outbound bank, and the inbound bank of inbound
  // requests and both kinds of snoop entry
  function automatic logic trk_in_otrk(rw_trk_t trk);
    trk_in_otrk = int'(trk) < ITRK_BASE;
  endfunction

  function automatic logic trk_in_itrk(rw_trk_t trk);
    trk_in_itrk = (int'(trk) >= ITRK_BASE) && (int'(trk) < N_TRK);
  endfunction

  // Agent-side request and snoop codes that the filter state is added to
  function automatic logic code_folds(rw_ecode_e code);
    case (code)
      EV_A_L_RDS, EV_A_L_RDU, EV_A_L_CLU, EV_A_L_WB, EV_A_L_EVICT, EV_A_F_SNPS, EV_A_F_SNPU:
      code_folds = 1'b1;
      default: code_folds = 1'b0;
    endcase
  endfunction

  // Agent-side requests that may need a filter way
  function automatic logic code_allocates(rw_ecode_e code);
    case (code)
      EV_A_L_RDS, EV_A_L_RDU, EV_A_L_CLU, EV_A_L_RDS_NH, EV_A_L_RDU_NH: code_allocates = 1'b1;
      default:                                                          code_allocates = 1'b0;
    endcase
  endfunction

  // Grant state passed to a peer whose other copies must survive it
  function automatic rw_cst_e cst_shared(rw_cst_e cst);
    case (cst)
      CST_E:   cst_shared = CST_S;
      CST_M:   cst_shared = CST_O;
      default: cst_shared = cst;
    endcase
  endfunction

  function automatic rw_fst_e cst_to_fst(rw_cst_e cst);
    case (cst)
      CST_S:        cst_to_fst = FST_S;
      CST_O:        cst_to_fst = FST_O;
      CST_E, CST_M: cst_to_fst = FST_E;
      default:      cst_to_fst = FST_I;
    endcase
  endfunction

  // Messages that read the victim slot
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic msg_reads_vslot(rw_tmsg_t msg);
    msg_reads_vslot = ((msg.dst == OQ_FAB_REQ) && (msg.var_ == 2'd1)) ||
                      ((msg.dst == OQ_FAB_DAT) && (msg.var_ == 2'd3));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The fields that a message of a queue can set, with the queue's own code.
  // The others are zero in every push of the queue, so commit drives them
  // zero and they take no part in its message select.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rw_omsg_t queue_fields(rw_omsg_t msg, rw_oq_e dst);
    queue_fields        = '0;
    queue_fields.dst    = dst;
    queue_fields.op     = msg.op;
    queue_fields.addr   = msg.addr;
    queue_fields.cst    = msg.cst;
    queue_fields.dirty  = msg.dirty;
    queue_fields.poison = msg.poison;
    case (dst)
      OQ_FAB_REQ: begin
        queue_fields.id = msg.id;
      end
      OQ_FAB_SNP: begin
        queue_fields.id       = msg.id;
        queue_fields.req_vld  = msg.req_vld;
        queue_fields.req_node = msg.req_node;
        queue_fields.req_id   = msg.req_id;
      end
      OQ_FAB_RSP: begin
        queue_fields.tgt   = msg.tgt;
        queue_fields.id    = msg.id;
        queue_fields.dbid  = msg.dbid;
        queue_fields.fwded = msg.fwded;
      end
      OQ_FAB_DAT: begin
        queue_fields.tgt        = msg.tgt;
        queue_fields.id         = msg.id;
        queue_fields.dbid       = msg.dbid;
        queue_fields.req_vld    = msg.req_vld;
        queue_fields.req_node   = msg.req_node;
        queue_fields.lslot      = msg.lslot;
        queue_fields.dat_vld    = msg.dat_vld;
        queue_fields.free_after = msg.free_after;
      end
      default: begin
        queue_fields.src_trk   = msg.src_trk;
        queue_fields.rslot     = msg.rslot;
        queue_fields.rel_vld   = msg.rel_vld;
        queue_fields.rel_keep  = msg.rel_keep;
        queue_fields.rel_trk   = msg.rel_trk;
        queue_fields.park_vld  = msg.park_vld;
        queue_fields.park_node = msg.park_node;
        queue_fields.park_id   = msg.park_id;
        if (dst == OQ_LNK_REQ) begin
          queue_fields.nh = msg.nh;
        end
        if ((dst == OQ_LNK_RSP) || (dst == OQ_LNK_DAT)) begin
          queue_fields.dst_trk = msg.dst_trk;
        end
        if (dst == OQ_LNK_DAT) begin
          queue_fields.lslot      = msg.lslot;
          queue_fields.dat_vld    = msg.dat_vld;
          queue_fields.free_after = msg.free_after;
        end
      end
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Load rule
  // ---------------------------------------------------------------------------

  // Rows refused when written through the table window, and by the table
  // assembler, which reads these two functions. A valid row is refused when
  // it sets a reserved bit, sends a message that its queue does not carry,
  // two messages on one queue, a filter or fast release code that is not
  // defined or a fast release that the engine cannot arm,
  // when it has two tracker actions, or when it writes the holder's state
  // and keeps its own tracker. The expressions may use only fields, named constants, sized
  // numbers, comparisons, !, && and ||, and a comparison is always in
  // parentheses.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic msg_refused(rw_tmsg_t msg);
    msg_refused = !((msg.dst == OQ_NONE) ||
                    ((msg.dst == OQ_FAB_REQ) && (msg.var_ <= 2'd1) &&
                     (msg.op >= OP_RD_SHARED) && (msg.op <= OP_WRITE_BACK)) ||
                    ((msg.dst == OQ_FAB_SNP) && (msg.var_ <= 2'd1) &&
                     ((msg.op == OP_SNP_SHARED) || (msg.op == OP_SNP_UNIQUE))) ||
                    ((msg.dst == OQ_FAB_RSP) &&
                     (((msg.op >= OP_COMP) && (msg.op <= OP_COMP_ACK)) ||
                      (msg.op == OP_ERR_RSP))) ||
                    ((msg.dst == OQ_FAB_DAT) &&
                     (msg.op >= OP_COMP_DATA) && (msg.op <= OP_WR_DATA)) ||
                    ((msg.dst == OQ_LNK_REQ) && (msg.var_ <= 2'd1) &&
                     (msg.op >= OP_RD_SHARED) && (msg.op <= OP_EVICT)) ||
                    ((msg.dst == OQ_LNK_SNP) && (msg.var_ == 2'd0) &&
                     ((msg.op == OP_SNP_SHARED) || (msg.op == OP_SNP_UNIQUE))) ||
                    ((msg.dst == OQ_LNK_RSP) && (msg.var_ <= 2'd1) &&
                     (msg.op >= OP_COMP) && (msg.op <= OP_ERR_RSP)) ||
                    ((msg.dst == OQ_LNK_DAT) && (msg.var_ <= 2'd2) &&
                     (msg.op >= OP_COMP_DATA) && (msg.op <= OP_WR_DATA)));
  endfunction

  // A grant of the stored state goes out as ErrRsp on LNK_RSP when the
  // stored state is I, so no other message of its row may use that queue
  function automatic logic grants_stored(rw_tmsg_t msg);
    grants_stored = (msg.dst == OQ_LNK_DAT) && (msg.op == OP_COMP_DATA) && (msg.st == MST_TRK);
  endfunction

  function automatic logic row_refused(rw_tent_t row);
    row_refused = row.vld &&
                  ((row.rsvd != 6'd0) ||
                   msg_refused(row.msg0) || msg_refused(row.msg1) ||
                   ((row.msg0.dst != OQ_NONE) && (row.msg0.dst == row.msg1.dst)) ||
                   ((row.sf_op == SF_ALLOC) &&
                    ((row.msg0.dst == OQ_LNK_SNP) || (row.msg1.dst == OQ_LNK_SNP))) ||
                   (row.sf_op > SF_SET_TRK) ||
                   (((row.frel == FREL_ON_ACK) || (row.frel == FREL_ON_TX)) && row.t_free) ||
                   ((row.frel == FREL_ON_TX) && (row.msg0.dst == OQ_FAB_RSP) &&
                    (row.msg0.var_ == 2'd2)) ||
                   ((row.frel == FREL_ACK_TX) &&
                    ((row.msg0.dst != OQ_LNK_DAT) && (row.msg1.dst != OQ_LNK_DAT))) ||
                   ((row.frel == FREL_ACK_TX) &&
                    (((row.msg0.dst == OQ_FAB_RSP) && (row.msg0.var_ == 2'd2)) ||
                     ((row.msg1.dst == OQ_FAB_RSP) && (row.msg1.var_ == 2'd2)))) ||
                   (grants_stored(row.msg0) && (row.msg1.dst == OQ_LNK_RSP)) ||
                   (grants_stored(row.msg1) && (row.msg0.dst == OQ_LNK_RSP)) ||
                   (row.t_alloc && row.t_wait) || (row.t_alloc && row.t_park) ||
                   (row.t_wait && row.t_park) ||
                   (row.t_hold && !row.t_free));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
