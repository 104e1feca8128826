// =============================================================================
// rw_pe_tb.sv
// Unit testbench of the protocol engine
// =============================================================================

module rw_pe_tb
  import rw_cfg_pkg::*;
  import rw_pkg::*;
;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam int RESET_CYCLES = 3;
  localparam int HOLD_CYCLES = 24;
  localparam int SETTLE = 12;
  localparam int NO_TRK = -1;
  localparam int N_SRC = 8;
  localparam rw_node_t NODE = 6'd17;

  // Error code of a row executed as not valid
  localparam logic [3:0] BAD_ROW_CODE = 4'd15;

  // Pipeline depth from select to commit, and the starvation limit
  localparam int COMMIT_LAT = 4;
  localparam int STARVE_LIMIT = 8;

  // Event sources, in port order
  localparam int SRC_FAB_REQ = 0;
  localparam int SRC_FAB_SNP = 1;
  localparam int SRC_FAB_RSP = 2;
  localparam int SRC_FAB_DAT = 3;
  localparam int SRC_LNK_REQ = 4;
  localparam int SRC_LNK_SNP = 5;
  localparam int SRC_LNK_RSP = 6;
  localparam int SRC_LNK_DAT = 7;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  logic                     clk;
  logic                     rst_n;

  logic                     en;
  logic        [       1:0] qsc_step;
  logic                     peer_lost;
  logic                     lnk_up;
  logic                     peer_absent;
  logic                     esc_home;
  logic                     esc_agent;
  logic                     busy;

  logic        [ N_SRC-1:0] src_vld;
  rw_evt_t     [ N_SRC-1:0] src_evt;
  logic        [ N_SRC-1:0] src_pop;

  logic                     wake_snp_vld;
  rw_trk_t                  wake_snp_trk;
  logic                     wake_snp_pop;
  logic                     wake_req_vld;
  rw_trk_t                  wake_req_trk;
  logic                     wake_req_resend;
  logic                     wake_req_moved;
  logic                     wake_req_pop;
  logic                     otrk_to_vld;
  rw_trk_t                  otrk_to_trk;
  logic                     otrk_to_pop;
  logic                     itrk_to_pop;
  logic                     otrk_pl_pop;
  logic                     itrk_pl_vld;
  rw_trk_t                  itrk_pl_trk;
  logic                     itrk_pl_pop;

  logic                     lrel_vld;
  rw_rel_t                  lrel;
  logic                     lrel_pop;
  logic                     park_vld;
  rw_node_t                 park_node;
  rw_fid_t                  park_id;

  logic        [ N_TRK-1:0] trk_vld_in;
  rw_state_t   [ N_TRK-1:0] trk_state_in;
  logic        [ N_TRK-1:0] trk_arr_in;
  rw_frel_e    [ N_TRK-1:0] trk_frel_in;
  logic        [       3:0] trk_avail;
  rw_trk_t     [       3:0] trk_free_id;
  logic        [       3:0] trk_alloc;
  logic                     trk_rd_vld;
  rw_trk_t                  trk_rd_trk;
  rw_trk_ent_t              trk_rd_ent;
  logic                     trk_wr_vld;
  rw_trk_t                  trk_wr_trk;
  rw_trk_ent_t              trk_wr_ent;
  logic                     trk_st_vld;
  rw_trk_t                  trk_st_trk;
  rw_state_t                trk_st_state;
  rw_frel_e                 trk_st_frel;
  logic                     arr_clr_vld;
  rw_trk_t                  arr_clr_trk;
  logic                     trk_free_vld;
  rw_trk_t                  trk_free_trk;
  logic                     trk_ret_vld;
  rw_trk_t                  trk_ret_trk;
  logic                     trk_frel_vld;
  rw_trk_t                  trk_frel_trk;

  logic                     cmp_vld;
  rw_addr_t                 cmp_addr;
  logic                     cmp_hit;
  rw_trk_t                  cmp_holder;
  logic                     cmp_woke;
  logic                     cmp_handoff;
  logic                     cfl_park_line;
  logic                     cfl_park_run;
  logic                     cfl_vld;
  rw_trk_t                  cfl_trk;
  rw_addr_t                 cfl_addr;
  logic                     cfl_ins;
  logic                     cfl_ins_holder;
  logic                     cfl_wait;
  logic                     cfl_park;
  rw_trk_t                  cfl_on_trk;
  logic                     cfl_rel;
  logic                     cfl_wkp;
  logic                     cfl_resend;
  logic                     cfl_moved;
  logic                     cfl_claim;
  logic        [ N_TRK-1:0] lock_hold_in;
  logic                     cfl_frel_vld;
  rw_trk_t                  cfl_frel_trk;

  logic                     sf_rd_vld;
  rw_addr_t                 sf_rd_addr;
  logic                     sf_hit;
  rw_way_t                  sf_hit_way;
  rw_sfway_t                sf_hit_ent;
  logic                     sf_alloc_ok;
  rw_way_t                  sf_alloc_way;
  logic                     sf_alloc_vic;
  rw_sfway_t                sf_alloc_ent;
  logic                     sf_wr_vld;
  rw_set_t                  sf_wr_set;
  rw_way_t                  sf_wr_way;
  rw_sfway_t                sf_wr_ent;

  logic        [       3:0] slot_avail1;
  logic        [       3:0] slot_avail2;
  rw_slot_t    [       1:0] slot_free_id;
  logic                     slot_alloc_vld;
  rw_kind_e                 slot_alloc_cls;
  logic                     slot_alloc_two;
  logic        [       1:0] slot_free_vld;
  rw_slot_t    [       1:0] slot_free_ids;

  logic        [  N_OQ-1:0] oq_vld;
  rw_omsg_t    [  N_OQ-1:0] oq_msg;
  logic        [  N_OQ-1:0] oq_afull;

  logic                     tbl_we;
  logic        [TIDX_W-1:0] tbl_waddr;
  logic        [ TBL_W-1:0] tbl_wdata;
  logic                     tbl_re;
  logic        [TIDX_W-1:0] tbl_raddr;
  logic        [ TBL_W-1:0] tbl_rdata;
  logic                     err_vld;
  logic        [       3:0] err_code;
  rw_tidx_t                 err_tidx;
  rw_trk_t                  err_trk;
  rw_addr_t                 err_addr;

  logic                     trc_vld;
  rw_trc_t                  trc;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rw_pe u_pe (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_node_id        (NODE),
    .i_en             (en),
    .i_qsc_step       (qsc_step),
    .i_peer_lost      (peer_lost),
    .i_lnk_up         (lnk_up),
    .i_peer_absent    (peer_absent),
    .i_esc_home       (esc_home),
    .i_esc_agent      (esc_agent),
    .o_busy           (busy),
    .i_fab_req_vld    (src_vld[SRC_FAB_REQ]),
    .i_fab_req_evt    (src_evt[SRC_FAB_REQ]),
    .o_fab_req_pop    (src_pop[SRC_FAB_REQ]),
    .i_fab_snp_vld    (src_vld[SRC_FAB_SNP]),
    .i_fab_snp_evt    (src_evt[SRC_FAB_SNP]),
    .o_fab_snp_pop    (src_pop[SRC_FAB_SNP]),
    .i_fab_rsp_vld    (src_vld[SRC_FAB_RSP]),
    .i_fab_rsp_evt    (src_evt[SRC_FAB_RSP]),
    .o_fab_rsp_pop    (src_pop[SRC_FAB_RSP]),
    .i_fab_dat_vld    (src_vld[SRC_FAB_DAT]),
    .i_fab_dat_evt    (src_evt[SRC_FAB_DAT]),
    .o_fab_dat_pop    (src_pop[SRC_FAB_DAT]),
    .i_lnk_req_vld    (src_vld[SRC_LNK_REQ]),
    .i_lnk_req_evt    (src_evt[SRC_LNK_REQ]),
    .o_lnk_req_pop    (src_pop[SRC_LNK_REQ]),
    .i_lnk_snp_vld    (src_vld[SRC_LNK_SNP]),
    .i_lnk_snp_evt    (src_evt[SRC_LNK_SNP]),
    .o_lnk_snp_pop    (src_pop[SRC_LNK_SNP]),
    .i_lnk_rsp_vld    (src_vld[SRC_LNK_RSP]),
    .i_lnk_rsp_evt    (src_evt[SRC_LNK_RSP]),
    .o_lnk_rsp_pop    (src_pop[SRC_LNK_RSP]),
    .i_lnk_dat_vld    (src_vld[SRC_LNK_DAT]),
    .i_lnk_dat_evt    (src_evt[SRC_LNK_DAT]),
    .o_lnk_dat_pop    (src_pop[SRC_LNK_DAT]),
    .i_wake_snp_vld   (wake_snp_vld),
    .i_wake_snp_trk   (wake_snp_trk),
    .o_wake_snp_pop   (wake_snp_pop),
    .i_wake_req_vld   (wake_req_vld),
    .i_wake_req_trk   (wake_req_trk),
    .i_wake_req_resend(wake_req_resend),
    .i_wake_req_moved (wake_req_moved),
    .o_wake_req_pop   (wake_req_pop),
    .i_otrk_to_vld    (otrk_to_vld),
    .i_otrk_to_trk    (otrk_to_trk),
    .i_otrk_to_epoch  ('0),
    .o_otrk_to_pop    (otrk_to_pop),
    .i_itrk_to_vld    (1'b0),
    .i_itrk_to_trk    ('0),
    .i_itrk_to_epoch  ('0),
    .o_itrk_to_pop    (itrk_to_pop),
    .i_otrk_pl_vld    (1'b0),
    .i_otrk_pl_trk    ('0),
    .o_otrk_pl_pop    (otrk_pl_pop),
    .i_itrk_pl_vld    (itrk_pl_vld),
    .i_itrk_pl_trk    (itrk_pl_trk),
    .o_itrk_pl_pop    (itrk_pl_pop),
    .i_lrel_vld       (lrel_vld),
    .i_lrel           (lrel),
    .o_lrel_pop       (lrel_pop),
    .o_park_vld       (park_vld),
    .o_park_node      (park_node),
    .o_park_id        (park_id),
    .i_park_rdy       (1'b1),
    .i_trk_vld        (trk_vld_in),
    .i_trk_state      (trk_state_in),
    .i_trk_rsp_arr    (trk_arr_in),
    .i_trk_frel       (trk_frel_in),
    .i_trk_avail      (trk_avail),
    .i_trk_free_id    (trk_free_id),
    .o_trk_alloc      (trk_alloc),
    .o_trk_rd_vld     (trk_rd_vld),
    .o_trk_rd_trk     (trk_rd_trk),
    .o_otrk_rd_vld    (),
    .o_itrk_rd_vld    (),
    .o_trk_rd_to      (),
    .o_trk_rd_to_trk  (),
    .o_otrk_rd_offer  (),
    .o_itrk_rd_offer  (),
    .i_trk_rd_ent     (trk_rd_ent),
    .i_trk_rd_epoch   ('0),
    .o_trk_wr_vld     (trk_wr_vld),
    .o_trk_wr_trk     (trk_wr_trk),
    .o_trk_wr_ent     (trk_wr_ent),
    .o_trk_st_vld     (trk_st_vld),
    .o_trk_st_trk     (trk_st_trk),
    .o_trk_st_state   (trk_st_state),
    .o_trk_st_frel    (trk_st_frel),
    .o_trk_free_vld   (trk_free_vld),
    .o_trk_free_trk   (trk_free_trk),
    .o_trk_ret_vld    (trk_ret_vld),
    .o_trk_ret_trk    (trk_ret_trk),
    .o_arr_clr_vld    (arr_clr_vld),
    .o_arr_clr_trk    (arr_clr_trk),
    .o_trk_frel_vld   (trk_frel_vld),
    .o_trk_frel_trk   (trk_frel_trk),
    .o_cmp_vld        (cmp_vld),
    .o_cmp_addr       (cmp_addr),
    .i_cmp_hit        (cmp_hit),
    .i_cmp_holder     (cmp_holder),
    .i_cmp_woke       (cmp_woke),
    .i_cmp_handoff    (cmp_handoff),
    .i_cmp_stale      (1'b0),
    .o_cfl_vld        (cfl_vld),
    .o_cfl_trk        (cfl_trk),
    .o_cfl_addr       (cfl_addr),
    .o_cfl_ins        (cfl_ins),
    .o_cfl_ins_holder (cfl_ins_holder),
    .o_cfl_wait       (cfl_wait),
    .o_cfl_park       (cfl_park),
    .o_cfl_park_line  (cfl_park_line),
    .o_cfl_park_run   (cfl_park_run),
    .o_cfl_on_trk     (cfl_on_trk),
    .o_cfl_rel        (cfl_rel),
    .o_cfl_wkp        (cfl_wkp),
    .o_cfl_resend     (cfl_resend),
    .o_cfl_moved      (cfl_moved),
    .o_cfl_claim      (cfl_claim),
    .i_lock_hold      (lock_hold_in),
    .o_cfl_frel_vld   (cfl_frel_vld),
    .o_cfl_frel_trk   (cfl_frel_trk),
    .i_cfl_busy       (1'b0),
    .o_sf_rd_vld      (sf_rd_vld),
    .o_sf_rd_addr     (sf_rd_addr),
    .i_sf_rd_rdy      (1'b1),
    .i_sf_hit         (sf_hit),
    .i_sf_hit_way     (sf_hit_way),
    .i_sf_hit_ent     (sf_hit_ent),
    .i_sf_alloc_ok    (sf_alloc_ok),
    .i_sf_alloc_way   (sf_alloc_way),
    .i_sf_alloc_vic   (sf_alloc_vic),
    .i_sf_alloc_ent   (sf_alloc_ent),
    .o_sf_wr_vld      (sf_wr_vld),
    .o_sf_wr_set      (sf_wr_set),
    .o_sf_wr_way      (sf_wr_way),
    .o_sf_wr_ent      (sf_wr_ent),
    .i_slot_avail1    (slot_avail1),
    .i_slot_avail2    (slot_avail2),
    .i_slot_free_id   (slot_free_id),
    .o_slot_alloc_vld (slot_alloc_vld),
    .o_slot_alloc_cls (slot_alloc_cls),
    .o_slot_alloc_two (slot_alloc_two),
    .o_slot_free_vld  (slot_free_vld),
    .o_slot_free_id   (slot_free_ids),
    .o_oq_vld         (oq_vld),
    .o_oq_msg         (oq_msg),
    .i_oq_afull       (oq_afull),
    .i_tbl_we         (tbl_we),
    .i_tbl_waddr      (tbl_waddr),
    .i_tbl_wdata      (tbl_wdata),
    .i_tbl_re         (tbl_re),
    .i_tbl_raddr      (tbl_raddr),
    .o_tbl_rdata      (tbl_rdata),
    .o_err_vld        (err_vld),
    .o_err_code       (err_code),
    .o_err_tidx       (err_tidx),
    .o_err_trk        (err_trk),
    .o_err_addr       (err_addr),
    .o_trc_vld        (trc_vld),
    .o_trc            (trc)
  );

  // ---------------------------------------------------------------------------
  // Stand-in state
  // ---------------------------------------------------------------------------

  // Trackers
  bit          t_vld     [   N_TRK];
  rw_state_t   t_state   [   N_TRK];
  bit          t_arr     [   N_TRK];
  rw_frel_e    t_frel    [   N_TRK];
  rw_trk_ent_t t_ent     [   N_TRK];
  bit          kind_block[       4];

  // Conflict unit: CAM, lock, retry queues, parking, wakes
  bit          c_act     [   N_TRK];
  bit          c_hold    [   N_TRK];
  rw_addr_t    c_line    [   N_TRK];
  int          c_on      [   N_TRK];
  bit          c_pline   [   N_TRK];
  bit          c_run     [   N_TRK];
  int          c_queue   [   N_TRK] [      $];
  bit          c_wsnp    [   N_TRK];
  bit          c_wreq    [   N_TRK];
  bit          c_wrsd    [   N_TRK];
  bit          c_mvd     [   N_TRK];

  // One outbound timeout offer, at the stamp that the tracker reads back
  int          to_q      [       $];

  // Filter, only the sets a test touches
  rw_sfway_t   sf_set    [rw_set_t] [SF_WAYS];
  int          sf_ptr;

  // Slots
  int          next_slot;
  int          slots_out;

  // Event sources and fast releases
  rw_evt_t     src_q     [   N_SRC] [      $];
  rw_rel_t     rel_q     [       $];

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  typedef struct {
    longint  cycle;
    int      src;
    rw_evt_t evt;
  } pop_rec_t;

  typedef struct {
    longint  cycle;
    rw_trc_t rec;
  } trc_rec_t;

  typedef struct {
    longint   cycle;
    int       queue;
    rw_omsg_t msg;
  } msg_rec_t;

  typedef struct {
    longint cycle;
    int     trk;
  } frel_rec_t;

  // Conflict unit command of one commit
  typedef struct {
    longint cycle;
    int     trk;
    bit     ins;
    bit     ins_holder;
    bit     waits;
    bit     park;
    int     on;
    bit     resend;
  } cfl_rec_t;

  pop_rec_t  pops          [$];
  trc_rec_t  trcs          [$];
  msg_rec_t  msgs          [$];
  frel_rec_t frels         [$];
  cfl_rec_t  cfls          [$];
  int        n_err;
  rw_tidx_t  last_err_tidx;
  logic      [3:0] last_err_code;
  int        last_err_trk;
  rw_addr_t  last_err_addr;
  int        n_park;
  rw_node_t  last_park_node;
  rw_fid_t   last_park_id;
  int        n_lrel_pop;
  int        n_cfl_frel;

  string     test_name;
  int        seed;
  longint    cycle;
  int        errors;

  function automatic void fail(string what, string expected, string seen);
    errors++;
    if (errors <= 10) begin
      $display("FAIL %s seed=%0d cycle=%0d %s: expected %s, seen %s", test_name, seed, cycle, what,
               expected, seen);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic int kind_base(rw_kind_e k);
    case (k)
      KIND_OTRK:    return OTRK_BASE;
      KIND_ITRK:    return ITRK_BASE;
      KIND_SNP_OUT: return SNP_OUT_BASE;
      default:      return SNP_IN_BASE;
    endcase
  endfunction

  function automatic int kind_size(rw_kind_e k);
    case (k)
      KIND_OTRK:    return N_OTRK;
      KIND_ITRK:    return N_ITRK;
      KIND_SNP_OUT: return N_SNP_OUT;
      default:      return N_SNP_IN;
    endcase
  endfunction

  function automatic int free_trk(rw_kind_e k);
    for (int t = kind_base(k); t < kind_base(k) + kind_size(k); t++) begin
      if (!t_vld[t]) return t;
    end
    return NO_TRK;
  endfunction

  function automatic int holder_of(rw_addr_t a);
    for (int t = 0; t < N_TRK; t++) begin
      if (c_act[t] && c_hold[t] && c_line[t] == a) return t;
    end
    return NO_TRK;
  endfunction

  function automatic rw_tidx_t tidx(rw_state_t st, rw_ecode_e code);
    return rw_tidx_t'({st, code});
  endfunction

  // Line address in a chosen filter set with a chosen tag
  function automatic rw_addr_t line_at(int set, int tag);
    return rw_addr_t'({rw_tag_t'(tag), rw_set_t'(set)});
  endfunction

  function automatic int oq_index(rw_oq_e q);
    return int'(q) - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Stand-in updates, one clock edge
  // ---------------------------------------------------------------------------

  function automatic bit c_woke(int t);
    return c_wsnp[t] || c_wreq[t];
  endfunction

  // Parked entries, requests included, wake on the parked port
  function automatic void cfl_unpark(int p);
    c_on[p]    = NO_TRK;
    c_pline[p] = 1'b0;
    c_run[p]   = 1'b0;
    c_wsnp[p]  = 1'b1;
  endfunction

  // The lowest snoop parked on the holder for its line takes the lock and
  // the retry queue, else the oldest waiter does
  function automatic void cfl_release(int t);
    int s = NO_TRK;
    if (c_hold[t]) begin
      for (int p = 0; p < N_TRK && s == NO_TRK; p++) begin
        if (c_on[p] == t && c_pline[p] && trk_kind(rw_trk_t'(p)) inside {KIND_SNP_OUT, KIND_SNP_IN})
          s = p;
      end
    end
    for (int p = 0; p < N_TRK; p++) begin
      if (c_on[p] == t) cfl_unpark(p);
    end
    if (s != NO_TRK) begin
      c_hold[s]  = 1'b1;
      c_queue[s] = c_queue[t];
    end else if (c_hold[t] && c_queue[t].size() != 0) begin
      int w = c_queue[t].pop_front();
      c_hold[w]  = 1'b1;
      c_wreq[w]  = 1'b1;
      c_queue[w] = c_queue[t];
    end
    c_queue[t].delete();
    c_act[t]  = 1'b0;
    c_hold[t] = 1'b0;
  endfunction

  function automatic void free_tracker(int t);
    t_vld[t]   = 1'b0;
    t_state[t] = ST_IDLE;
    t_frel[t]  = FREL_NONE;
  endfunction

  // Lookup reads see the commit of the same cycle
  rw_trk_ent_t rd_ent_nxt;
  bit          cmp_hit_nxt;
  rw_trk_t     cmp_holder_nxt;
  bit          cmp_woke_nxt;
  bit          cmp_handoff_nxt;

  task automatic stand_in_step(bit s_cmp_vld, rw_addr_t s_cmp_addr, bit s_rd_vld, rw_trk_t s_rd_trk,
                               bit s_sf_rd_vld, rw_addr_t s_sf_rd_addr);
    // Trackers
    for (int k = 0; k < 4; k++) begin
      if (trk_alloc[k]) begin
        int t = int'(trk_free_id[k]);
        t_vld[t]   = 1'b1;
        t_state[t] = ST_IDLE;
        t_frel[t]  = FREL_NONE;
      end
    end
    if (trk_wr_vld) t_ent[int'(trk_wr_trk)] = trk_wr_ent;
    if (trk_st_vld) begin
      t_state[int'(trk_st_trk)] = trk_st_state;
      t_frel[int'(trk_st_trk)]  = trk_st_frel;
    end
    if (arr_clr_vld) t_arr[int'(arr_clr_trk)] = 1'b0;
    if (trk_free_vld) free_tracker(int'(trk_free_trk));
    if (trk_ret_vld) free_tracker(int'(trk_ret_trk));
    if (trk_frel_vld) begin
      free_tracker(int'(trk_frel_trk));
      frels.push_back('{cycle, int'(trk_frel_trk)});
    end
    if (otrk_to_pop && otrk_to_vld) void'(to_q.pop_front());

    // Conflict unit
    if (wake_snp_pop && wake_snp_vld) begin
      c_wsnp[int'(wake_snp_trk)] = 1'b0;
      for (int p = 0; p < N_TRK; p++) begin
        if (c_on[p] == int'(wake_snp_trk) && c_run[p]) cfl_unpark(p);
      end
    end
    if (wake_req_pop && wake_req_vld) begin
      c_wreq[int'(wake_req_trk)] = 1'b0;
      c_wrsd[int'(wake_req_trk)] = 1'b0;
      c_mvd[int'(wake_req_trk)]  = 1'b0;
      for (int p = 0; p < N_TRK; p++) begin
        if (c_on[p] == int'(wake_req_trk) && c_run[p]) cfl_unpark(p);
      end
    end
    if (cfl_vld) begin
      int t = int'(cfl_trk);
      if (cfl_ins || cfl_wait) begin
        c_act[t]  = 1'b1;
        c_line[t] = cfl_addr;
        c_hold[t] = cfl_ins_holder && !cfl_wait;
      end
      if (cfl_wait) begin
        int h = int'(cfl_on_trk);
        c_queue[h].push_back(t);
      end
      if (cfl_park && cfl_park_run && !c_woke(int'(cfl_on_trk))) begin
        c_wsnp[t] = 1'b1;
      end else if (cfl_park) begin
        c_on[t]    = int'(cfl_on_trk);
        c_pline[t] = cfl_park_line;
        c_run[t]   = cfl_park_run;
      end
      if (cfl_rel) cfl_release(t);
      if (cfl_wkp) begin
        for (int p = 0; p < N_TRK; p++) begin
          if (c_on[p] == t) cfl_unpark(p);
        end
      end
      if (cfl_resend) begin
        c_wrsd[t] = 1'b1;
        c_mvd[t]  = 1'b0;
      end
      if (cfl_moved && c_wrsd[t]) c_mvd[t] = 1'b1;

      // The claimed request goes to the head of the snoop's queue
      if (cfl_claim) begin
        int w = int'(cfl_on_trk);
        c_hold[w]  = 1'b0;
        c_wreq[w]  = 1'b0;
        c_queue[t] = c_queue[w];
        c_queue[t].push_front(w);
        c_queue[w].delete();
      end
    end
    if (cfl_frel_vld) cfl_release(int'(cfl_frel_trk));

    // Filter
    if (sf_wr_vld) sf_set[sf_wr_set][int'(sf_wr_way)] = sf_wr_ent;

    // Slots
    if (slot_alloc_vld) slots_out += slot_alloc_two ? 2 : 1;
    if (slot_free_vld[0]) slots_out--;
    if (slot_free_vld[1]) slots_out--;

    // Lookup results
    if (s_rd_vld) rd_ent_nxt = t_ent[int'(s_rd_trk)];
    if (s_cmp_vld) begin
      int h = holder_of(s_cmp_addr);
      cmp_hit_nxt    = h != NO_TRK;
      cmp_holder_nxt = (h != NO_TRK) ? rw_trk_t'(h) : '0;
      cmp_woke_nxt   = h != NO_TRK && c_woke(h);
      cmp_handoff_nxt = h != NO_TRK && c_wreq[h];
    end
    if (s_sf_rd_vld) sf_lookup(s_sf_rd_addr);
  endtask

  // Hit on a tag match in a valid or pending way, allocation of an invalid
  // unpinned way first and then a valid unpinned one by a rotating pointer
  rw_sfway_t none_way;
  bit        sf_hit_nxt;
  rw_way_t   sf_hit_way_nxt;
  rw_sfway_t sf_hit_ent_nxt;
  bit        sf_alloc_ok_nxt;
  rw_way_t   sf_alloc_way_nxt;
  bit        sf_alloc_vic_nxt;
  rw_sfway_t sf_alloc_ent_nxt;

  function automatic void sf_touch(rw_set_t s);
    if (!sf_set.exists(s)) begin
      for (int w = 0; w < SF_WAYS; w++) sf_set[s][w] = none_way;
    end
  endfunction

  function automatic void sf_lookup(rw_addr_t a);
    rw_set_t s = addr_set(a);
    rw_tag_t tg = addr_tag(a);
    int      inv = NO_TRK;
    int      vic = NO_TRK;
    sf_touch(s);
    sf_hit_nxt     = 1'b0;
    sf_hit_way_nxt = '0;
    sf_hit_ent_nxt = none_way;
    for (int w = 0; w < SF_WAYS; w++) begin
      rw_sfway_t e = sf_set[s][w];
      if (e.tag == tg && (e.st != FST_I || e.pend || e.pin)) begin
        sf_hit_nxt     = 1'b1;
        sf_hit_way_nxt = rw_way_t'(w);
        sf_hit_ent_nxt = e;
      end
      if (!e.pin && !e.pend && e.st == FST_I && inv == NO_TRK) inv = w;
    end
    for (int i = 0; i < SF_WAYS; i++) begin
      int w = (sf_ptr + i) % SF_WAYS;
      if (!sf_set[s][w].pin && !sf_set[s][w].pend && vic == NO_TRK) vic = w;
    end
    sf_alloc_ok_nxt  = inv != NO_TRK || vic != NO_TRK;
    sf_alloc_way_nxt = rw_way_t'(inv != NO_TRK ? inv : (vic != NO_TRK ? vic : 0));
    sf_alloc_vic_nxt = inv == NO_TRK && vic != NO_TRK;
    sf_alloc_ent_nxt = (inv == NO_TRK && vic != NO_TRK) ? sf_set[s][vic] : none_way;
  endfunction

  // Drive every stand-in output from the updated state
  task automatic drive_inputs();
    int k_free[4];
    for (int t = 0; t < N_TRK; t++) begin
      trk_vld_in[t]   = t_vld[t];
      trk_state_in[t] = t_state[t];
      trk_arr_in[t]   = t_arr[t];
      lock_hold_in[t] = c_act[t] && c_hold[t];
      trk_frel_in[t]  = t_frel[t];
    end
    for (int k = 0; k < 4; k++) begin
      k_free[k]      = free_trk(rw_kind_e'(k));
      trk_avail[k]   = k_free[k] != NO_TRK && !kind_block[k];
      trk_free_id[k] = (k_free[k] != NO_TRK) ? rw_trk_t'(k_free[k]) : '0;
    end
    trk_rd_ent      = rd_ent_nxt;
    cmp_hit         = cmp_hit_nxt;
    cmp_holder      = cmp_holder_nxt;
    cmp_woke        = cmp_woke_nxt;
    cmp_handoff     = cmp_handoff_nxt;
    sf_hit          = sf_hit_nxt;
    sf_hit_way      = sf_hit_way_nxt;
    sf_hit_ent      = sf_hit_ent_nxt;
    sf_alloc_ok     = sf_alloc_ok_nxt;
    sf_alloc_way    = sf_alloc_way_nxt;
    sf_alloc_vic    = sf_alloc_vic_nxt;
    sf_alloc_ent    = sf_alloc_ent_nxt;

    // Wakes, lowest tracker first
    wake_snp_vld    = 1'b0;
    wake_snp_trk    = '0;
    wake_req_vld    = 1'b0;
    wake_req_trk    = '0;
    wake_req_resend = 1'b0;
    wake_req_moved  = 1'b0;
    for (int t = N_TRK - 1; t >= 0; t--) begin
      if (c_wsnp[t]) begin
        wake_snp_vld = 1'b1;
        wake_snp_trk = rw_trk_t'(t);
      end
      if (c_wreq[t] || c_wrsd[t]) begin
        wake_req_vld    = 1'b1;
        wake_req_trk    = rw_trk_t'(t);
        wake_req_resend = c_wrsd[t];
        wake_req_moved  = c_wrsd[t] && c_mvd[t];
      end
    end
    otrk_to_vld = to_q.size() != 0;
    otrk_to_trk = otrk_to_vld ? rw_trk_t'(to_q[0]) : '0;

    // Slots: fresh IDs every cycle
    slot_free_id[0] = rw_slot_t'(next_slot % N_SLOT);
    slot_free_id[1] = rw_slot_t'((next_slot + 1) % N_SLOT);

    // Event sources and fast releases
    for (int i = 0; i < N_SRC; i++) begin
      src_vld[i] = src_q[i].size() != 0;
      src_evt[i] = src_vld[i] ? src_q[i][0] : '0;
    end
    lrel_vld = rel_q.size() != 0;
    lrel     = lrel_vld ? rel_q[0] : '0;
  endtask

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------

  task automatic tick();
    bit                   s_cmp_vld;
    rw_addr_t             s_cmp_addr;
    bit                   s_rd_vld;
    rw_trk_t              s_rd_trk;
    bit                   s_sf_vld;
    rw_addr_t             s_sf_addr;
    bit       [N_SRC-1:0] s_pop;
    bit                   s_lrel_pop;
    bit                   s_pl_pop;

    #3;
    s_cmp_vld  = cmp_vld;
    s_cmp_addr = cmp_addr;
    s_rd_vld   = trk_rd_vld;
    s_rd_trk   = trk_rd_trk;
    s_sf_vld   = sf_rd_vld;
    s_sf_addr  = sf_rd_addr;
    s_pop      = src_pop;
    s_lrel_pop = lrel_pop && lrel_vld;
    s_pl_pop   = itrk_pl_pop && itrk_pl_vld;

    // Records of this cycle
    if (rst_n) begin
      for (int i = 0; i < N_SRC; i++) begin
        if (src_pop[i] && !src_vld[i])
          fail($sformatf("source %0d pop", i), "only when valid", "pop");
        if (src_pop[i] && src_vld[i]) pops.push_back('{cycle, i, src_evt[i]});
      end
      if (trc_vld && !trc.frel) trcs.push_back('{cycle, trc});
      if (cfl_vld) begin
        cfls.push_back('{cycle, int'(cfl_trk), cfl_ins, cfl_ins_holder, cfl_wait, cfl_park,
                         int'(cfl_on_trk), cfl_resend});
      end
      for (int q = 0; q < N_OQ; q++) begin
        if (oq_vld[q]) msgs.push_back('{cycle, q, oq_msg[q]});
      end
      if (err_vld) begin
        n_err++;
        last_err_tidx = err_tidx;
        last_err_code = err_code;
        last_err_trk  = int'(err_trk);
        last_err_addr = err_addr;
      end
      if (park_vld) begin
        n_park++;
        last_park_node = park_node;
        last_park_id   = park_id;
      end
      if (s_lrel_pop) n_lrel_pop++;
      if (cfl_frel_vld) n_cfl_frel++;
      if ($test$plusargs("TRACE_PORTS")) begin
        $display("cycle %0d cmp %b %010h hit %b/%0d lrel %b/%b frel %b/%0d cfl_frel %b", cycle,
                 cmp_vld, cmp_addr, cmp_hit, cmp_holder, lrel_vld, lrel_pop, trk_frel_vld,
                 trk_frel_trk, cfl_frel_vld);
      end
    end

    @(posedge clk);
    if (rst_n) begin
      stand_in_step(s_cmp_vld, s_cmp_addr, s_rd_vld, s_rd_trk, s_sf_vld, s_sf_addr);
      for (int i = 0; i < N_SRC; i++) begin
        if (s_pop[i] && src_q[i].size() != 0) void'(src_q[i].pop_front());
      end
      if (s_lrel_pop) void'(rel_q.pop_front());
      next_slot += 2;
    end
    #1;
    if (s_pl_pop) itrk_pl_vld = 1'b0;
    cycle++;
    drive_inputs();
  endtask

  task automatic run(int n);
    repeat (n) tick();
  endtask

  // ---------------------------------------------------------------------------
  // Reset and table
  // ---------------------------------------------------------------------------

  function automatic void stand_in_reset();
    for (int t = 0; t < N_TRK; t++) begin
      free_tracker(t);
      t_ent[t]   = '0;
      c_act[t]   = 1'b0;
      c_hold[t]  = 1'b0;
      c_line[t]  = '0;
      c_on[t]    = NO_TRK;
      c_pline[t] = 1'b0;
      c_run[t]   = 1'b0;
      c_queue[t].delete();
      c_wsnp[t] = 1'b0;
      c_wreq[t] = 1'b0;
      c_wrsd[t] = 1'b0;
      c_mvd[t]  = 1'b0;
    end
    to_q.delete();
    for (int k = 0; k < 4; k++) kind_block[k] = 1'b0;
    sf_set.delete();
    sf_ptr    = 0;
    next_slot = 0;
    slots_out = 0;
    for (int i = 0; i < N_SRC; i++) src_q[i].delete();
    rel_q.delete();
    pops.delete();
    trcs.delete();
    msgs.delete();
    frels.delete();
    cfls.delete();
    n_err            = 0;
    n_park           = 0;
    n_lrel_pop       = 0;
    n_cfl_frel       = 0;
    rd_ent_nxt       = '0;
    cmp_hit_nxt      = 1'b0;
    cmp_woke_nxt     = 1'b0;
    cmp_handoff_nxt  = 1'b0;
    cmp_holder_nxt   = '0;
    sf_hit_nxt       = 1'b0;
    sf_hit_way_nxt   = '0;
    sf_hit_ent_nxt   = '0;
    sf_alloc_ok_nxt  = 1'b0;
    sf_alloc_way_nxt = '0;
    sf_alloc_vic_nxt = 1'b0;
    sf_alloc_ent_nxt = '0;
  endfunction

  task automatic do_reset();
    rst_n       = 1'b0;
    en          = 1'b0;
    qsc_step    = 2'd0;
    peer_lost   = 1'b0;
    itrk_pl_vld = 1'b0;
    itrk_pl_trk = '0;
    lnk_up      = 1'b1;
    peer_absent = 1'b0;
    esc_home    = 1'b0;
    esc_agent   = 1'b0;
    oq_afull    = '0;
    slot_avail1 = '1;
    slot_avail2 = '1;
    tbl_we      = 1'b0;
    tbl_waddr   = '0;
    tbl_wdata   = '0;
    tbl_re      = 1'b0;
    tbl_raddr   = '0;
    stand_in_reset();
    drive_inputs();
    repeat (RESET_CYCLES) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  rw_tent_t table_img[TBL_DEPTH];

  function automatic rw_tent_t row(rw_state_t nxt);
    rw_tent_t r = '0;
    r.vld = 1'b1;
    r.nxt = nxt;
    return r;
  endfunction

  function automatic rw_tmsg_t tmsg(rw_oq_e dst, rw_op_e op, rw_mst_e st, int variant);
    rw_tmsg_t m;
    m.dst  = dst;
    m.op   = op;
    m.st   = st;
    m.var_ = 2'(variant);
    return m;
  endfunction

  function automatic void set_row(rw_state_t st, rw_ecode_e code, rw_tent_t r);
    table_img[int'(tidx(st, code))] = r;
  endfunction

  // Write the image through the window, engine disabled
  task automatic load_table();
    en = 1'b0;
    for (int i = 0; i < TBL_DEPTH; i++) begin
      tbl_we    = 1'b1;
      tbl_waddr = TIDX_W'(i);
      tbl_wdata = table_img[i];
      tick();
    end
    tbl_we = 1'b0;
    tick();
    en = 1'b1;
  endtask

  // Rows shared by the tests
  function automatic void base_table();
    rw_tent_t r;
    for (int i = 0; i < TBL_DEPTH; i++) table_img[i] = '0;

    // Fabric RdShared: outbound tracker, link request
    r         = row(4'd1);
    r.t_alloc = 1'b1;
    r.save    = 1'b1;
    r.slot_op = SLOT_KEEP;
    r.msg0    = tmsg(OQ_LNK_REQ, OP_RD_SHARED, MST_EVT, 0);
    set_row(ST_IDLE, EV_H_F_RDS, r);

    // Link Comp and Stale on outbound trackers
    r = row(4'd3);
    set_row(4'd1, EV_H_L_COMP, r);
    r         = row(ST_IDLE);
    r.t_free  = 1'b1;
    r.slot_op = SLOT_FREE;
    set_row(4'd3, EV_H_L_STALE, r);
    set_row(4'd1, EV_H_L_STALE, '0);

    // Link CompData, then release on transmission or on CompAck
    r      = row(4'd2);
    r.msg0 = tmsg(OQ_FAB_DAT, OP_COMP_DATA, MST_EVT, 0);
    r.frel = FREL_ON_ACK;
    set_row(4'd1, EV_H_L_COMPDATA, r);
    r      = row(4'd4);
    r.msg0 = tmsg(OQ_LNK_RSP, OP_SNP_RSP, MST_I, 0);
    r.frel = FREL_ON_TX;
    set_row(4'd5, EV_H_L_COMP, r);

    // Link snoop of a peer-homed line, answered at once
    r      = row(ST_IDLE);
    r.msg0 = tmsg(OQ_LNK_RSP, OP_SNP_RSP, MST_I, 0);
    set_row(ST_IDLE, EV_H_L_SNPS, r);
    set_row(4'd3, EV_H_L_SNPS, r);
    set_row(4'd5, EV_H_L_SNPS, row(4'd5));

    // Link RdShared of a local line that the peer does not hold
    r         = row(4'd1);
    r.t_alloc = 1'b1;
    r.save    = 1'b1;
    r.slot_op = SLOT_KEEP;
    r.sf_op   = SF_ALLOC;
    r.msg0    = tmsg(OQ_FAB_REQ, OP_RD_SHARED, MST_EVT, 0);
    set_row(ST_IDLE, rw_ecode_e'(EV_A_L_RDS + FST_I), r);

    // Fabric snoop of a local line, filter miss and exclusive hit
    r      = row(ST_IDLE);
    r.msg0 = tmsg(OQ_FAB_RSP, OP_SNP_RSP, MST_I, 1);
    set_row(ST_IDLE, rw_ecode_e'(EV_A_F_SNPS + FST_I), r);
    set_row(ST_IDLE, rw_ecode_e'(EV_A_F_SNPS + FST_E), '0);

    // Fabric Comp for an inbound tracker writes its line exclusive
    r        = row(4'd2);
    r.sf_op  = SF_SET_E;
    r.sf_pin = 1'b0;
    set_row(4'd1, EV_A_F_COMP, r);
  endfunction

  // ---------------------------------------------------------------------------
  // Preset trackers and events
  // ---------------------------------------------------------------------------

  function automatic void preset_trk(int t, rw_state_t st, rw_addr_t a, bit holder);
    t_vld[t]          = 1'b1;
    t_state[t]        = st;
    t_ent[t]          = '0;
    t_ent[t].addr     = a;
    t_ent[t].slot     = rw_slot_t'(t % N_SLOT);
    t_ent[t].req_node = 6'd5;
    t_ent[t].req_id   = rw_fid_t'(32'h100 + t);
    c_act[t]          = 1'b1;
    c_line[t]         = a;
    c_hold[t]         = holder;
  endfunction

  // Inbound tracker t in state st, reading line x, whose victim y waits in
  // the given way of y's set. A victim slot of '1 is one given back at peer
  // loss or taken by a snoop's answer.
  function automatic void vic_preset(int t, rw_state_t st, rw_addr_t x, rw_addr_t y, int way,
                                     rw_slot_t vs, rw_cst_e saved);
    rw_sfway_t w = none_way;

    preset_trk(t, st, x, 1'b1);
    t_ent[t].vslot = vs;
    t_ent[t].vtag  = addr_tag(y);
    t_ent[t].way   = rw_way_t'(way);
    t_ent[t].cst   = saved;

    w.tag   = addr_tag(y);
    w.st    = FST_E;
    w.pin   = 1'b1;
    w.pend  = 1'b1;
    w.owner = OWNER_W'(t - ITRK_BASE);
    sf_touch(addr_set(y));
    sf_set[addr_set(y)][way] = w;
  endfunction

  // The image that the table source assembles to, so that the rows checked
  // are the ones the table carries
  task automatic load_shipped();
    logic [63:0] image[TBL_DEPTH];

    $readmemh("table/rw_table.hex", image);
    for (int i = 0; i < TBL_DEPTH; i++) table_img[i] = rw_tent_t'(image[i]);
    load_table();
  endtask

  function automatic rw_evt_t trk_evt(rw_ecode_e code, int t);
    rw_evt_t e = '0;
    e.code    = code;
    e.trk_vld = 1'b1;
    e.trk     = rw_trk_t'(t);
    e.addr    = t_ent[t].addr;
    e.node    = 6'd9;
    e.id      = bridge_id(t_ent[t].slot, rw_trk_t'(t));
    e.cst     = CST_S;
    return e;
  endfunction

  function automatic rw_evt_t new_evt(rw_ecode_e code, rw_addr_t a);
    rw_evt_t e = '0;
    e.code = code;
    e.addr = a;
    e.node = 6'd3;
    e.id   = rw_fid_t'($urandom);
    return e;
  endfunction

  function automatic void push(int src, rw_evt_t e);
    src_q[src].push_back(e);
  endfunction

  function automatic int pop_index(int src, int n);
    int k = 0;
    foreach (pops[i]) begin
      if (pops[i].src == src) begin
        if (k == n) return i;
        k++;
      end
    end
    return NO_TRK;
  endfunction

  function automatic int trc_of(int t, int n);
    int k = 0;
    foreach (trcs[i]) begin
      if (int'(trcs[i].rec.trk) == t) begin
        if (k == n) return i;
        k++;
      end
    end
    return NO_TRK;
  endfunction

  function automatic int count_pops(int src);
    int n = 0;
    foreach (pops[i]) if (pops[i].src == src) n++;
    return n;
  endfunction

  task automatic expect_trc(int t, int n, rw_tidx_t exp);
    int i = trc_of(t, n);
    if (i == NO_TRK) begin
      fail($sformatf("trace of tracker %0d, transition %0d", t, n), $sformatf("index %03h", exp),
           "none");
    end else if (trcs[i].rec.tidx != exp) begin
      fail($sformatf("trace index of tracker %0d, transition %0d", t, n), $sformatf("%03h", exp),
           $sformatf("%03h", trcs[i].rec.tidx));
    end
  endtask

  task automatic expect_no_error();
    if (n_err != 0) begin
      fail("error report", "none", $sformatf("%0d, last index %03h", n_err, last_err_tidx));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests: table, throughput and interlocks
  // ---------------------------------------------------------------------------

  task automatic test_table_window();
    rw_tent_t exp[16];
    for (int i = 0; i < 16; i++) begin
      exp[i]      = rw_tent_t'({$urandom, $urandom});
      exp[i].rsvd = '0;
      tbl_we      = 1'b1;
      tbl_waddr   = TIDX_W'(i * 67);
      tbl_wdata   = exp[i];
      tick();
    end
    tbl_we = 1'b0;
    for (int i = 15; i >= 0; i--) begin
      tbl_re    = 1'b1;
      tbl_raddr = TIDX_W'(i * 67);
      run(3);
      if (tbl_rdata !== exp[i]) begin
        fail($sformatf("table row %03h read back", i * 67), $sformatf("%016h", exp[i]), $sformatf(
             "%016h", tbl_rdata));
      end
    end
    tbl_re = 1'b0;
  endtask

  // Independent responses retire one a cycle
  task automatic test_stream();
    int n = N_OTRK;
    int first;
    int last;
    for (int t = 0; t < n; t++) preset_trk(t, 4'd1, line_at(t * 3, 7 + t), 1'b1);
    drive_inputs();
    for (int t = 0; t < n; t++) push(SRC_LNK_RSP, trk_evt(EV_H_L_COMP, t));
    run(n + SETTLE);

    if (count_pops(SRC_LNK_RSP) != n) begin
      fail("link response pops", $sformatf("%0d", n), $sformatf("%0d", count_pops(SRC_LNK_RSP)));
    end
    if (trcs.size() != n) begin
      fail("transitions", $sformatf("%0d", n), $sformatf("%0d", trcs.size()));
    end else begin
      first = int'(trcs[0].cycle);
      last  = int'(trcs[n-1].cycle);
      if (last - first != n - 1) begin
        fail("cycles for the stream", $sformatf("%0d", n - 1), $sformatf("%0d", last - first));
      end
    end
    for (int t = 0; t < n; t++) begin
      expect_trc(t, 0, tidx(4'd1, EV_H_L_COMP));
      if (t_state[t] != 4'd3)
        fail($sformatf("state of tracker %0d", t), "3", $sformatf("%0d", t_state[t]));
    end
    expect_no_error();
  endtask

  // A second event for the same tracker reads the state the first wrote
  task automatic test_stall_trk();
    int t = 5;
    int a;
    int b;
    preset_trk(t, 4'd1, line_at(100, 1), 1'b1);
    drive_inputs();
    push(SRC_LNK_RSP, trk_evt(EV_H_L_COMP, t));
    push(SRC_LNK_RSP, trk_evt(EV_H_L_STALE, t));
    run(SETTLE + 8);
    expect_trc(t, 0, tidx(4'd1, EV_H_L_COMP));
    expect_trc(t, 1, tidx(4'd3, EV_H_L_STALE));
    a = trc_of(t, 0);
    b = trc_of(t, 1);
    if (a != NO_TRK && b != NO_TRK && trcs[b].cycle - trcs[a].cycle < COMMIT_LAT) begin
      fail("commit spacing on one tracker", $sformatf(">= %0d", COMMIT_LAT), $sformatf(
           "%0d", trcs[b].cycle - trcs[a].cycle));
    end
    if (t_vld[t]) fail("tracker freed by Stale", "free", "valid");
    expect_no_error();
  endtask

  // A new snoop reads the holder state that an older response wrote
  task automatic test_stall_line();
    int       h = 9;
    rw_addr_t x = line_at(200, 3);
    preset_trk(h, 4'd1, x, 1'b1);
    drive_inputs();
    push(SRC_LNK_RSP, trk_evt(EV_H_L_COMP, h));
    push(SRC_LNK_SNP, new_evt(EV_H_L_SNPS, x));
    run(SETTLE + 8);
    expect_trc(h, 0, tidx(4'd1, EV_H_L_COMP));
    if (trcs.size() != 2) begin
      fail("transitions", "2", $sformatf("%0d", trcs.size()));
    end else if (trcs[1].rec.tidx != tidx(4'd3, EV_H_L_SNPS)) begin
      fail("snoop index", $sformatf("%03h", tidx(4'd3, EV_H_L_SNPS)), $sformatf(
           "%03h", trcs[1].rec.tidx));
    end else if (trcs[1].cycle - trcs[0].cycle < COMMIT_LAT) begin
      fail("commit spacing on one line", $sformatf(">= %0d", COMMIT_LAT), $sformatf(
           "%0d", trcs[1].cycle - trcs[0].cycle));
    end
    expect_no_error();
  endtask

  // A snoop on another line of the same set sees the way the response wrote
  task automatic test_stall_set();
    int        t = ITRK_BASE + 4;
    int        set = 37;
    rw_addr_t  x = line_at(set, 11);
    rw_addr_t  y = line_at(set, 12);
    rw_sfway_t w;

    // Way 2 holds y exclusive, the tracker of x owns way 2
    preset_trk(t, 4'd1, x, 1'b1);
    t_ent[t].way = rw_way_t'(2);
    sf_touch(addr_set(x));
    w                      = none_way;
    w.tag                  = addr_tag(y);
    w.st                   = FST_E;
    sf_set[addr_set(y)][2] = w;
    drive_inputs();

    push(SRC_FAB_RSP, trk_evt(EV_A_F_COMP, t));
    push(SRC_FAB_SNP, new_evt(EV_A_F_SNPS, y));
    run(SETTLE + 8);
    expect_trc(t, 0, tidx(4'd1, EV_A_F_COMP));
    if (trcs.size() != 2) begin
      fail("transitions", "2", $sformatf("%0d", trcs.size()));
    end else if (trcs[1].rec.tidx != tidx(ST_IDLE, rw_ecode_e'(EV_A_F_SNPS + FST_I))) begin
      fail("snoop index after the way was rewritten", $sformatf(
           "%03h", tidx(ST_IDLE, rw_ecode_e'(EV_A_F_SNPS + FST_I))), $sformatf(
           "%03h", trcs[1].rec.tidx));
    end
    if (sf_set[addr_set(x)][2].tag != addr_tag(x) || sf_set[addr_set(x)][2].st != FST_E) begin
      fail("way 2 after Comp", "line x exclusive", "other");
    end
    expect_no_error();
  endtask

  // ---------------------------------------------------------------------------
  // Tests: admission
  // ---------------------------------------------------------------------------

  task automatic expect_held(int src, string why);
    int prior = count_pops(src);
    run(HOLD_CYCLES);
    if (count_pops(src) != prior) begin
      fail($sformatf("source %0d with %s", src, why), "not taken", "taken");
    end
  endtask

  task automatic expect_taken(int src, string why);
    int prior = count_pops(src);
    run(SETTLE);
    if (count_pops(src) == prior) begin
      fail($sformatf("source %0d with %s", src, why), "taken", "not taken");
    end
  endtask

  // Requests wait on any almost-full queue
  task automatic test_admit_afull();
    for (int q = 0; q < N_OQ; q++) begin
      oq_afull    = '0;
      oq_afull[q] = 1'b1;
      push(SRC_FAB_REQ, new_evt(EV_H_F_RDS, line_at(300 + q, 1)));
      expect_held(SRC_FAB_REQ, $sformatf("output queue %0d almost full", q));
      oq_afull = '0;
      expect_taken(SRC_FAB_REQ, "no queue almost full");
    end
    expect_no_error();
  endtask

  // Responses wait only on the queues they can reach: both response and data
  // queues and the fabric snoop queue
  task automatic test_admit_rsp_class();
    int t = 0;
    for (int q = 0; q < N_OQ; q++) begin
      preset_trk(t, 4'd1, line_at(400 + q, 2), 1'b1);
      drive_inputs();
      oq_afull    = '0;
      oq_afull[q] = 1'b1;
      push(SRC_LNK_RSP, trk_evt(EV_H_L_COMP, t));
      if (q inside {oq_index(OQ_FAB_REQ), oq_index(OQ_LNK_REQ), oq_index(OQ_LNK_SNP)}) begin
        expect_taken(SRC_LNK_RSP, $sformatf("request queue %0d almost full", q));
      end else begin
        expect_held(SRC_LNK_RSP, $sformatf("queue %0d almost full", q));
        oq_afull = '0;
        expect_taken(SRC_LNK_RSP, "no queue almost full");
      end
      oq_afull = '0;
      t++;
    end
    expect_no_error();
  endtask

  // Snoops wait on every queue but the two request queues, which drain only
  // on request credit
  task automatic test_admit_snp_class();
    for (int q = 0; q < N_OQ; q++) begin
      oq_afull    = '0;
      oq_afull[q] = 1'b1;
      push(SRC_FAB_SNP, new_evt(rw_ecode_e'(EV_A_F_SNPS), line_at(450 + q, 3)));
      if (q inside {oq_index(OQ_FAB_REQ), oq_index(OQ_LNK_REQ)}) begin
        expect_taken(SRC_FAB_SNP, $sformatf("request queue %0d almost full", q));
      end else begin
        expect_held(SRC_FAB_SNP, $sformatf("queue %0d almost full", q));
        oq_afull = '0;
        expect_taken(SRC_FAB_SNP, "no queue almost full");
      end
      oq_afull = '0;
    end
    expect_no_error();
  endtask

  // A new request needs a tracker of its kind
  task automatic test_admit_trk();
    kind_block[KIND_OTRK] = 1'b1;
    drive_inputs();
    push(SRC_FAB_REQ, new_evt(EV_H_F_RDS, line_at(500, 1)));
    preset_trk(ITRK_BASE, 4'd1, line_at(501, 1), 1'b1);
    drive_inputs();
    push(SRC_FAB_RSP, trk_evt(EV_A_F_COMP, ITRK_BASE));
    expect_held(SRC_FAB_REQ, "no outbound tracker");
    if (count_pops(SRC_FAB_RSP) != 1) fail("response without trackers", "taken", "not taken");
    kind_block[KIND_OTRK] = 1'b0;
    drive_inputs();
    expect_taken(SRC_FAB_REQ, "a free outbound tracker");
    expect_no_error();
  endtask

  // Outbound requests need one slot, inbound requests two
  task automatic test_admit_slot();
    slot_avail1[KIND_OTRK] = 1'b0;
    slot_avail2[KIND_OTRK] = 1'b0;
    push(SRC_FAB_REQ, new_evt(EV_H_F_RDS, line_at(600, 1)));
    expect_held(SRC_FAB_REQ, "no outbound slot");
    slot_avail1[KIND_OTRK] = 1'b1;
    expect_taken(SRC_FAB_REQ, "one outbound slot");

    slot_avail2[KIND_ITRK] = 1'b0;
    push(SRC_LNK_REQ, new_evt(rw_ecode_e'(EV_A_L_RDS), line_at(601, 1)));
    expect_held(SRC_LNK_REQ, "one inbound slot");
    slot_avail2[KIND_ITRK] = 1'b1;
    expect_taken(SRC_LNK_REQ, "two inbound slots");
    expect_no_error();
  endtask

  // Escalation blocks new requests of its own side only
  task automatic test_admit_esc();
    esc_home = 1'b1;
    push(SRC_FAB_REQ, new_evt(EV_H_F_RDS, line_at(700, 1)));
    push(SRC_LNK_REQ, new_evt(rw_ecode_e'(EV_A_L_RDS), line_at(701, 1)));
    expect_held(SRC_FAB_REQ, "home side escalated");
    if (count_pops(SRC_LNK_REQ) != 1)
      fail("link request, home side escalated", "taken", "not taken");
    esc_home = 1'b0;
    expect_taken(SRC_FAB_REQ, "escalation over");

    esc_agent = 1'b1;
    push(SRC_LNK_REQ, new_evt(rw_ecode_e'(EV_A_L_RDS), line_at(702, 1)));
    push(SRC_FAB_REQ, new_evt(EV_H_F_RDS, line_at(703, 1)));
    expect_held(SRC_LNK_REQ, "agent side escalated");
    if (count_pops(SRC_FAB_REQ) != 2)
      fail("fabric request, agent side escalated", "taken", "not taken");
    esc_agent = 1'b0;
    expect_taken(SRC_LNK_REQ, "escalation over");
    expect_no_error();
  endtask

  // Quiesce steps close fabric requests, link requests, then all snoops
  task automatic test_admit_quiesce();
    qsc_step = 2'd1;
    push(SRC_FAB_REQ, new_evt(EV_H_F_RDS, line_at(800, 1)));
    push(SRC_LNK_REQ, new_evt(rw_ecode_e'(EV_A_L_RDS), line_at(801, 1)));
    push(SRC_FAB_SNP, new_evt(rw_ecode_e'(EV_A_F_SNPS), line_at(802, 1)));
    push(SRC_LNK_SNP, new_evt(EV_H_L_SNPS, line_at(803, 1)));
    expect_held(SRC_FAB_REQ, "quiesce step 1");
    if (count_pops(SRC_LNK_REQ) != 1) fail("link request in step 1", "taken", "not taken");
    if (count_pops(SRC_FAB_SNP) != 1) fail("fabric snoop in step 1", "taken", "not taken");
    if (count_pops(SRC_LNK_SNP) != 1) fail("link snoop in step 1", "taken", "not taken");

    qsc_step = 2'd2;
    push(SRC_LNK_REQ, new_evt(rw_ecode_e'(EV_A_L_RDS), line_at(804, 1)));
    push(SRC_FAB_SNP, new_evt(rw_ecode_e'(EV_A_F_SNPS), line_at(805, 1)));
    expect_held(SRC_LNK_REQ, "quiesce step 2");
    if (count_pops(SRC_FAB_SNP) != 2) fail("fabric snoop in step 2", "taken", "not taken");

    qsc_step = 2'd3;
    push(SRC_FAB_SNP, new_evt(rw_ecode_e'(EV_A_F_SNPS), line_at(806, 1)));
    push(SRC_LNK_SNP, new_evt(EV_H_L_SNPS, line_at(807, 1)));
    expect_held(SRC_FAB_SNP, "quiesce step 3");
    if (count_pops(SRC_LNK_SNP) != 1) fail("link snoop in step 3", "not taken", "taken");

    qsc_step = 2'd0;
    run(SETTLE);
    if (count_pops(
            SRC_FAB_REQ
        ) != 1 || count_pops(
            SRC_LNK_REQ
        ) != 2 || count_pops(
            SRC_FAB_SNP
        ) != 3 || count_pops(
            SRC_LNK_SNP
        ) != 2) begin
      fail("sources after quiesce", "all taken", "some left");
    end

    // Disabled engine takes nothing
    en = 1'b0;
    push(SRC_LNK_SNP, new_evt(EV_H_L_SNPS, line_at(808, 1)));
    expect_held(SRC_LNK_SNP, "engine disabled");
    en = 1'b1;
    expect_taken(SRC_LNK_SNP, "engine enabled");
    expect_no_error();
  endtask

  // ---------------------------------------------------------------------------
  // Tests: priority
  // ---------------------------------------------------------------------------

  // Responses prior snoops prior requests when nothing starves
  task automatic test_priority();
    for (int t = 0; t < 4; t++) preset_trk(t, 4'd1, line_at(900 + t, 1), 1'b1);
    drive_inputs();
    push(SRC_FAB_REQ, new_evt(EV_H_F_RDS, line_at(910, 1)));
    push(SRC_LNK_SNP, new_evt(EV_H_L_SNPS, line_at(911, 1)));
    for (int t = 0; t < 4; t++) push(SRC_LNK_RSP, trk_evt(EV_H_L_COMP, t));
    run(SETTLE + 6);
    if (pops.size() != 6) begin
      fail("events taken", "6", $sformatf("%0d", pops.size()));
    end else begin
      for (int i = 0; i < 4; i++) begin
        if (pops[i].src != SRC_LNK_RSP)
          fail($sformatf("selection %0d", i), "response", $sformatf("source %0d", pops[i].src));
      end
      if (pops[4].src != SRC_LNK_SNP)
        fail("selection 4", "snoop", $sformatf("source %0d", pops[4].src));
      if (pops[5].src != SRC_FAB_REQ)
        fail("selection 5", "request", $sformatf("source %0d", pops[5].src));
    end
    expect_no_error();
  endtask

  // Under a steady stream of responses, a snoop and a request each get
  // through within the starvation limit
  task automatic test_starvation();
    int n = N_OTRK - 8;
    int s;
    int r;
    for (int t = 0; t < n; t++) preset_trk(t, 4'd1, line_at(1000 + t * 5, 1), 1'b1);
    drive_inputs();
    for (int t = 0; t < n; t++) push(SRC_LNK_RSP, trk_evt(EV_H_L_COMP, t));
    push(SRC_LNK_SNP, new_evt(EV_H_L_SNPS, line_at(1400, 1)));
    push(SRC_FAB_REQ, new_evt(EV_H_F_RDS, line_at(1401, 1)));
    kind_block[KIND_OTRK] = 1'b0;
    run(n + SETTLE);
    s = pop_index(SRC_LNK_SNP, 0);
    r = pop_index(SRC_FAB_REQ, 0);
    if (s == NO_TRK || s > STARVE_LIMIT) begin
      fail("snoop selection among responses", $sformatf("<= %0d", STARVE_LIMIT), $sformatf("%0d", s
           ));
    end
    if (r == NO_TRK || r > 2 * STARVE_LIMIT + 1) begin
      fail("request selection among responses", $sformatf("<= %0d", 2 * STARVE_LIMIT + 1),
           $sformatf("%0d", r));
    end
    if (s == 0) fail("first selection", "a response", "the snoop");
    expect_no_error();
  endtask

  // ---------------------------------------------------------------------------
  // Tests: fast release
  // ---------------------------------------------------------------------------

  // Armed on transmission: the release frees the tracker and line and sends
  // the parked CompAck without a transition
  task automatic test_frel_tx();
    int      t = 12;
    rw_rel_t r;
    int      prior;
    preset_trk(t, 4'd5, line_at(1500, 1), 1'b1);
    drive_inputs();
    push(SRC_LNK_RSP, trk_evt(EV_H_L_COMP, t));
    run(SETTLE);
    expect_trc(t, 0, tidx(4'd5, EV_H_L_COMP));
    if (t_frel[t] != FREL_ON_TX) fail("armed release", "FREL_ON_TX", $sformatf("%0d", t_frel[t]));

    prior       = trcs.size();
    r           = '0;
    r.trk       = rw_trk_t'(t);
    r.park_vld  = 1'b1;
    r.park_node = 6'd21;
    r.park_id   = 20'h5a5a5;
    rel_q.push_back(r);
    run(SETTLE);
    if (n_lrel_pop != 1) fail("release taken", "1", $sformatf("%0d", n_lrel_pop));
    if (frels.size() != 1 || frels[0].trk != t)
      fail("tracker fast release", $sformatf("%0d", t), "other or none");
    if (t_vld[t]) fail("tracker after release", "free", "valid");
    if (c_act[t]) fail("line after release", "released", "held");
    if (n_park != 1 || last_park_id != 20'h5a5a5)
      fail("parked CompAck", "one, id 5a5a5", $sformatf("%0d", n_park));
    if (trcs.size() != prior)
      fail("transitions for the release", "0", $sformatf("%0d", trcs.size() - prior));
    expect_no_error();
  endtask

  // Armed on CompAck: the local CompAck is consumed without a transition
  task automatic test_frel_ack();
    int t = 14;
    int prior;
    preset_trk(t, 4'd1, line_at(1600, 1), 1'b1);
    drive_inputs();
    push(SRC_LNK_DAT, trk_evt(EV_H_L_COMPDATA, t));
    run(SETTLE);
    expect_trc(t, 0, tidx(4'd1, EV_H_L_COMPDATA));
    if (t_frel[t] != FREL_ON_ACK) fail("armed release", "FREL_ON_ACK", $sformatf("%0d", t_frel[t]));
    prior = trcs.size();
    push(SRC_FAB_RSP, trk_evt(EV_H_F_COMPACK, t));
    run(SETTLE);
    if (count_pops(SRC_FAB_RSP) != 1)
      fail("CompAck taken", "1", $sformatf("%0d", count_pops(SRC_FAB_RSP)));
    if (t_vld[t]) fail("tracker after CompAck", "free", "valid");
    if (c_act[t]) fail("line after CompAck", "released", "held");
    if (trcs.size() != prior)
      fail("transitions for the CompAck", "0", $sformatf("%0d", trcs.size() - prior));
    expect_no_error();
  endtask

  // A release may go ahead of a snoop held in lookup, which then repeats its
  // reads and is keyed without the released holder. Otherwise the release
  // waits until the snoop, keyed on the holder, has committed.
  task automatic test_frel_interlock();
    int      t = 16;
    rw_rel_t r;
    int      a;
    bit      first;
    preset_trk(t, 4'd5, line_at(1700, 1), 1'b1);
    t_frel[t] = FREL_ON_TX;
    drive_inputs();
    push(SRC_LNK_SNP, new_evt(EV_H_L_SNPS, line_at(1700, 1)));
    run(1);
    r     = '0;
    r.trk = rw_trk_t'(t);
    rel_q.push_back(r);
    run(SETTLE);
    if (frels.size() != 1 || trcs.size() != 1) begin
      fail("fast releases and snoop transitions", "1 and 1", $sformatf(
           "%0d and %0d", frels.size(), trcs.size()));
      return;
    end
    a     = int'(trcs[0].cycle);
    first = frels[0].cycle < a;
    if (frels[0].cycle == a && trcs[0].rec.holder_vld && int'(trcs[0].rec.holder) == t) begin
      fail("release in the cycle of a commit that names it", "other cycles", $sformatf(
           "cycle %0d", a));
    end else if (first && (trcs[0].rec.holder_vld || trcs[0].rec.tidx != tidx(
            ST_IDLE, EV_H_L_SNPS
        ))) begin
      fail("snoop after the release", $sformatf(
           "key %03h without holder", tidx(ST_IDLE, EV_H_L_SNPS)), $sformatf(
           "key %03h holder %0d",
           trcs[0].rec.tidx,
           trcs[0].rec.holder_vld ? int'(trcs[0].rec.holder) : -1
           ));
    end else if (!first && (!trcs[0].rec.holder_vld || int'(trcs[0].rec.holder) != t ||
                            trcs[0].rec.tidx != tidx(
            4'd5, EV_H_L_SNPS
        ))) begin
      fail("snoop before the release", $sformatf("key %03h holder %0d", tidx(4'd5, EV_H_L_SNPS), t),
           $sformatf("key %03h", trcs[0].rec.tidx));
    end
  endtask

  // A release never fires while an event for its own tracker is between
  // lookup and commit. The release is offered at several delays after the
  // event, so that one offer finds the event in lookup.
  task automatic test_frel_own();
    for (int delay = 0; delay < 4; delay++) begin
      int      t = 20 + delay;
      rw_rel_t r;
      int      prior_pops;
      int      prior_trcs;
      int      prior_frels;
      longint  taken;
      longint  done;
      longint  fired;
      preset_trk(t, 4'd5, line_at(1710 + delay, 1), 1'b1);
      t_frel[t] = FREL_ON_TX;
      drive_inputs();
      prior_pops  = pops.size();
      prior_trcs  = trcs.size();
      prior_frels = frels.size();
      push(SRC_LNK_RSP, trk_evt(EV_H_L_COMP, t));
      run(delay);
      r     = '0;
      r.trk = rw_trk_t'(t);
      rel_q.push_back(r);
      run(SETTLE);
      if (pops.size() != prior_pops + 1 || trcs.size() != prior_trcs + 1 ||
          frels.size() != prior_frels + 1) begin
        fail($sformatf("pops, transitions and releases at delay %0d", delay), "1, 1 and 1",
             $sformatf(
             "%0d, %0d and %0d",
             pops.size() - prior_pops,
             trcs.size() - prior_trcs,
             frels.size() - prior_frels
             ));
        continue;
      end
      taken = pops[prior_pops].cycle;
      done  = trcs[prior_trcs].cycle;
      fired = frels[prior_frels].cycle;
      if (fired > taken && fired < done) begin
        fail($sformatf("release of tracker %0d at delay %0d", t, delay), $sformatf(
             "by cycle %0d or after cycle %0d", taken, done), $sformatf("cycle %0d", fired));
      end
    end
  endtask

  // A holder whose wake is not yet taken has not run. Here it is a peer
  // snoop that took the line lock from the holder it was parked on. A new
  // snoop parks on it until select takes that wake and is then keyed behind
  // it, and a new request waits on it.
  task automatic test_woke_key();
    int       h = SNP_IN_BASE + 2;
    rw_addr_t x = line_at(1750, 2);
    int       snp                  [$];
    int       own = -1;
    int       req                  [$];
    preset_trk(h, ST_IDLE, x, 1'b1);
    t_ent[h].code = EV_H_L_SNPS;
    c_wsnp[h]     = 1'b1;
    push(SRC_LNK_SNP, new_evt(EV_H_L_SNPS, x));
    push(SRC_FAB_REQ, new_evt(EV_H_F_RDS, x));
    drive_inputs();
    run(4 * SETTLE);
    foreach (trcs[i]) begin
      rw_ecode_e code = rw_ecode_e'(trcs[i].rec.tidx[ECODE_W-1:0]);
      if (int'(trcs[i].rec.trk) == h) own = i;
      else if (code == EV_H_L_SNPS) snp.push_back(i);
      else if (code == EV_H_F_RDS) req.push_back(i);
    end
    if (own < 0) begin
      fail("holder's woken snoop", "one transition", "none");
      return;
    end
    if (snp.size() != 2) begin
      fail("new snoop transitions", "2", $sformatf("%0d", snp.size()));
    end else begin
      if (snp[0] > own || trcs[snp[0]].rec.tent != '0 || !trcs[snp[0]].rec.holder_vld ||
          int'(trcs[snp[0]].rec.holder) != h)
        fail("first snoop transition", $sformatf("hardware park on %0d before it runs", h),
             $sformatf("record %0d key %03h", snp[0], trcs[snp[0]].rec.tidx));
      if (snp[1] < own || trcs[snp[1]].rec.tent == '0)
        fail("snoop after the holder ran", "a table row", $sformatf(
             "record %0d key %03h", snp[1], trcs[snp[1]].rec.tidx));
    end
    if (req.size() != 1 || trcs[req[0]].rec.tent != '0 || !trcs[req[0]].rec.holder_vld ||
        int'(trcs[req[0]].rec.holder) != h)
      fail("new request", $sformatf("hardware wait on %0d", h), req.size() == 1 ? $sformatf(
           "key %03h", trcs[req[0]].rec.tidx) : "no single transition");
    expect_no_error();
  endtask

  // A woken inbound request in state 0 has not run, and while the fabric
  // request queue is almost full it cannot replay. A new snoop of its line,
  // which the filter shows invalid, is keyed past it on state 0 and answered.
  // A snoop of a line that the filter shows shared still parks on its woken
  // holder, and is keyed again once the room returns and the holder has run.
  task automatic test_woke_past();
    int        h = ITRK_BASE + 1;
    int        g = ITRK_BASE + 2;
    rw_addr_t  x = line_at(1760, 2);
    rw_addr_t  y = line_at(1770, 3);
    rw_sfway_t w;
    rw_tidx_t  key_x;
    rw_tent_t  r;
    int        own_h                  [$];
    int        own_g                  [$];
    int        snp_x                  [$];
    int        snp_y                  [$];

    key_x = tidx(ST_IDLE, rw_ecode_e'(EV_A_F_SNPS + FST_I));

    // Replay of the read on a shared line, and the snoop keyed behind it
    r         = row(4'd1);
    r.t_alloc = 1'b1;
    r.save    = 1'b1;
    r.slot_op = SLOT_KEEP;
    r.msg0    = tmsg(OQ_FAB_REQ, OP_RD_SHARED, MST_EVT, 0);
    set_row(ST_IDLE, rw_ecode_e'(EV_A_L_RDS + FST_S), r);
    r      = row(ST_IDLE);
    r.msg0 = tmsg(OQ_FAB_RSP, OP_SNP_RSP, MST_I, 1);
    set_row(4'd1, rw_ecode_e'(EV_A_F_SNPS + FST_S), r);
    load_table();

    preset_trk(h, ST_IDLE, x, 1'b1);
    t_ent[h].code = EV_A_L_RDS;
    preset_trk(g, ST_IDLE, y, 1'b1);
    t_ent[g].code = EV_A_L_RDS;
    sf_touch(addr_set(x));
    sf_touch(addr_set(y));
    w                      = none_way;
    w.tag                  = addr_tag(y);
    w.st                   = FST_S;
    sf_set[addr_set(y)][1] = w;
    c_wsnp[h]              = 1'b1;
    c_wsnp[g]              = 1'b1;
    oq_afull               = '0;
    oq_afull[oq_index(OQ_FAB_REQ)] = 1'b1;
    drive_inputs();

    push(SRC_FAB_SNP, new_evt(rw_ecode_e'(EV_A_F_SNPS), x));
    push(SRC_FAB_SNP, new_evt(rw_ecode_e'(EV_A_F_SNPS), y));
    run(4 * SETTLE);

    // Without room
    foreach (trcs[i]) begin
      if (int'(trcs[i].rec.trk) == h) own_h.push_back(i);
      else if (int'(trcs[i].rec.trk) == g) own_g.push_back(i);
      else if (trcs[i].rec.addr == x) snp_x.push_back(i);
      else if (trcs[i].rec.addr == y) snp_y.push_back(i);
    end
    if (own_h.size() != 0 || own_g.size() != 0)
      fail("woken requests without room", "no transition", $sformatf(
           "%0d and %0d", own_h.size(), own_g.size()));
    if (snp_x.size() != 1) begin
      fail("snoop of the invalid line", "one transition", $sformatf("%0d", snp_x.size()));
    end else if (trcs[snp_x[0]].rec.tidx != key_x || trcs[snp_x[0]].rec.tent == '0 ||
                 trcs[snp_x[0]].rec.bad_row ||
                 !trcs[snp_x[0]].rec.holder_vld || int'(trcs[snp_x[0]].rec.holder) != h) begin
      fail("snoop of the invalid line", $sformatf("row %03h keyed past %0d", key_x, h),
           $sformatf("key %03h, row %0b", trcs[snp_x[0]].rec.tidx, trcs[snp_x[0]].rec.tent != '0));
    end
    if (snp_y.size() != 1 || trcs[snp_y[0]].rec.tent != '0 || !trcs[snp_y[0]].rec.holder_vld ||
        int'(trcs[snp_y[0]].rec.holder) != g)
      fail("snoop of the shared line", $sformatf("hardware park on %0d", g), $sformatf(
           "%0d transitions", snp_y.size()));

    // With room again
    oq_afull = '0;
    drive_inputs();
    run(6 * SETTLE);
    own_g.delete();
    snp_y.delete();
    foreach (trcs[i]) begin
      if (int'(trcs[i].rec.trk) == g) own_g.push_back(i);
      else if (int'(trcs[i].rec.trk) != h && trcs[i].rec.addr == y) snp_y.push_back(i);
    end
    if (own_g.size() == 0) begin
      fail("woken request of the shared line", "a transition", "none");
    end else if (snp_y.size() != 2 || snp_y[1] < own_g[0] || trcs[snp_y[1]].rec.tent == '0) begin
      fail("snoop of the shared line after its holder ran", "a table row", $sformatf(
           "%0d transitions", snp_y.size()));
    end
    expect_no_error();
  endtask

  // A request parked on a back-invalidation victim can be woken on the snoop
  // port while the way is still pending, by the row of a dirty answer. It
  // keeps its own line lock, is keyed on its own state and parks again on
  // the way's owner. The owner's row of that key would make it wait.
  // Once the victim is finished it replays on a line out of the filter.
  task automatic test_wake_pend();
    int        o = ITRK_BASE + 1;
    int        r = ITRK_BASE + 2;
    rw_addr_t  x = line_at(1780, 2);
    rw_addr_t  v = line_at(1780, 5);
    rw_state_t o_st = 4'd6;
    rw_sfway_t w;
    rw_tent_t  rw;
    int        own                    [$];

    rw        = row(ST_IDLE);
    rw.t_wait = 1'b1;
    rw.save   = 1'b1;
    set_row(o_st, rw_ecode_e'(EV_A_L_WB + FST_E), rw);
    rw         = row(ST_IDLE);
    rw.msg0    = tmsg(OQ_LNK_RSP, OP_STALE, MST_EVT, 0);
    rw.t_free  = 1'b1;
    rw.slot_op = SLOT_FREE;
    set_row(ST_IDLE, rw_ecode_e'(EV_A_L_WB + FST_I), rw);
    load_table();

    preset_trk(o, o_st, x, 1'b1);
    t_ent[o].code = EV_A_L_RDS;
    preset_trk(r, ST_IDLE, v, 1'b1);
    t_ent[r].code = EV_A_L_WB;
    sf_touch(addr_set(v));
    w                      = none_way;
    w.tag                  = addr_tag(v);
    w.st                   = FST_E;
    w.pin                  = 1'b1;
    w.pend                 = 1'b1;
    w.owner                = OWNER_W'(o - ITRK_BASE);
    sf_set[addr_set(v)][0] = w;
    c_wsnp[r]              = 1'b1;
    drive_inputs();
    run(4 * SETTLE);

    // Woken with the way pending
    foreach (trcs[i]) if (int'(trcs[i].rec.trk) == r) own.push_back(i);
    if (own.size() != 1) begin
      fail("woken request on a pending way", "one transition", $sformatf("%0d", own.size()));
      return;
    end
    if (trcs[own[0]].rec.tidx != tidx(ST_IDLE, rw_ecode_e'(EV_A_L_WB + FST_E)) ||
        trcs[own[0]].rec.tent != '0)
      fail("woken request on a pending way", $sformatf(
           "hardware case keyed %03h", tidx(ST_IDLE, rw_ecode_e'(EV_A_L_WB + FST_E))),
           $sformatf("key %03h, row %0b", trcs[own[0]].rec.tidx, trcs[own[0]].rec.tent != '0));
    if (trcs[own[0]].rec.holder_vld && int'(trcs[own[0]].rec.holder) != r)
      fail("holder of the woken request", $sformatf("%0d or none", r), $sformatf(
           "%0d", trcs[own[0]].rec.holder));
    if (c_on[r] != o || c_pline[r])
      fail("park of the woken request", $sformatf("victim park on %0d", o), $sformatf(
           "on %0d, line %0b", c_on[r], c_pline[r]));
    if (!c_act[r] || !c_hold[r] || c_queue[o].size() != 0)
      fail("line lock of the woken request", "kept, no waiter on the owner", $sformatf(
           "holder %0b, %0d waiters on %0d", c_hold[r], c_queue[o].size(), o));

    // Victim finished: the way holds the owner's line, invalid and pinned
    w                      = none_way;
    w.tag                  = addr_tag(x);
    w.pin                  = 1'b1;
    sf_set[addr_set(v)][0] = w;
    cfl_unpark(r);
    drive_inputs();
    run(4 * SETTLE);
    own.delete();
    foreach (trcs[i]) if (int'(trcs[i].rec.trk) == r) own.push_back(i);
    if (own.size() != 2 || trcs[own[1]].rec.tidx != tidx(ST_IDLE, rw_ecode_e'(EV_A_L_WB + FST_I)) ||
        trcs[own[1]].rec.tent == '0 || !trcs[own[1]].rec.trk_free)
      fail("replay after the victim", $sformatf(
           "row %03h, tracker freed", tidx(ST_IDLE, rw_ecode_e'(EV_A_L_WB + FST_I))),
           own.size() == 2 ? $sformatf("key %03h, row %0b", trcs[own[1]].rec.tidx,
           trcs[own[1]].rec.tent != '0) : $sformatf("%0d transitions", own.size()));
    expect_no_error();
  endtask

  // ---------------------------------------------------------------------------
  // Tests: errors and reset
  // ---------------------------------------------------------------------------

  // An invalid row logs the key and completes the read with poisoned
  // CompData. The requester answers that with CompAck, so the tracker named
  // by the DBID must stay allocated until the CompAck frees it.
  task automatic test_bad_row();
    rw_addr_t x = line_at(1800, 9);
    int       m = NO_TRK;
    int       t;
    push(SRC_FAB_REQ, new_evt(EV_H_F_RDU, x));
    run(SETTLE);
    if (n_err != 1) begin
      fail("error reports", "1", $sformatf("%0d", n_err));
    end else begin
      if (last_err_tidx != tidx(ST_IDLE, EV_H_F_RDU)) begin
        fail("error index", $sformatf("%03h", tidx(ST_IDLE, EV_H_F_RDU)), $sformatf(
             "%03h", last_err_tidx));
      end
      if (last_err_addr != x)
        fail("error address", $sformatf("%010h", x), $sformatf("%010h", last_err_addr));
    end
    if (trcs.size() != 1 || !trcs[0].rec.bad_row)
      fail("trace of the bad row", "bad_row set", "other");
    foreach (msgs[i]) begin
      if (msgs[i].queue == oq_index(OQ_FAB_DAT) && msgs[i].msg.op == OP_COMP_DATA) m = i;
    end
    if (m == NO_TRK) begin
      fail("error completion", "poisoned CompData to the requester", "none");
      return;
    end
    if (!msgs[m].msg.poison) fail("error completion poison", "1", "0");
    t = int'(id_trk(msgs[m].msg.dbid));
    if (!t_vld[t]) begin
      fail($sformatf("tracker %0d named by the DBID", t), "allocated", "free");
      return;
    end

    push(SRC_FAB_RSP, trk_evt(EV_H_F_COMPACK, t));
    src_q[SRC_FAB_RSP][0].id = msgs[m].msg.dbid;
    run(SETTLE);
    foreach (t_vld[i]) begin
      if (t_vld[i]) fail($sformatf("tracker %0d after the CompAck", i), "free", "valid");
    end
    if (n_err != 1) fail("error reports after the CompAck", "1", $sformatf("%0d", n_err));
  endtask

  // One row written through the table port, engine stopped
  task automatic write_row(rw_state_t st, rw_ecode_e code, rw_tent_t r);
    en        = 1'b0;
    tbl_we    = 1'b1;
    tbl_waddr = tidx(st, code);
    tbl_wdata = r;
    tick();
    tbl_we = 1'b0;
    tick();
    en = 1'b1;
  endtask

  // A row that passes the load rule but is undefined for the event that
  // finds it runs as an invalid row: code 15 with its key, the error
  // completion for a new event, and nothing else. Each case names the key,
  // the tracker an existing event is for and the completion a new one gets.
  task automatic expect_undef(string what, int src, rw_evt_t e, rw_tidx_t key, int t,
                              rw_oq_e cpl_q, rw_op_e cpl_op);
    int        err0 = n_err;
    int        trc0 = trcs.size();
    int        msg0 = msgs.size();
    rw_state_t st0  = (t == NO_TRK) ? ST_IDLE : t_state[t];
    push(src, e);
    run(SETTLE);
    if (n_err != err0 + 1 || last_err_code != BAD_ROW_CODE || last_err_tidx != key) begin
      fail({what, ": error report"}, $sformatf("one, code 15, index %03h", key), $sformatf(
           "%0d, code %0d, index %03h", n_err - err0, last_err_code, last_err_tidx));
    end
    if (trcs.size() != trc0 + 1) begin
      fail({what, ": transitions"}, "1", $sformatf("%0d", trcs.size() - trc0));
      return;
    end
    if (!trcs[trc0].rec.bad_row || trcs[trc0].rec.sf_wr || trcs[trc0].rec.trk_free ||
        trcs[trc0].rec.vslot_free)
      fail({what, ": trace"}, "bad_row, no filter write, no tracker or victim slot free", $sformatf(
           "bad_row %b sf_wr %b trk_free %b vslot_free %b", trcs[trc0].rec.bad_row,
           trcs[trc0].rec.sf_wr, trcs[trc0].rec.trk_free, trcs[trc0].rec.vslot_free));
    if (t != NO_TRK) begin
      if (msgs.size() != msg0) fail({what, ": messages"}, "none", $sformatf("%0d", msgs.size() - msg0));
      if (!t_vld[t] || t_state[t] != st0)
        fail({what, ": tracker"}, $sformatf("valid in state %0d", st0), $sformatf(
             "valid %b state %0d", t_vld[t], t_state[t]));
      if (c_queue[t].size() != 0 || c_on[t] != NO_TRK)
        fail({what, ": conflict lists"}, "untouched", "entered");
    end else if (msgs.size() != msg0 + 1 || msgs[msg0].queue != oq_index(cpl_q) ||
                 msgs[msg0].msg.op != cpl_op) begin
      fail({what, ": completion"}, $sformatf("op %0d on queue %0d", cpl_op, oq_index(cpl_q)),
           msgs.size() == msg0 + 1 ? $sformatf("op %0d on queue %0d", msgs[msg0].msg.op,
           msgs[msg0].queue) : $sformatf("%0d messages", msgs.size() - msg0));
    end
  endtask

  // Each group of rows that only the event makes undefined, and beside them
  // the same fields where the event defines them
  task automatic test_undef_rows();
    int       h  = 2;
    int       o  = 5;
    int       so = SNP_OUT_BASE + 1;
    int       n;
    rw_tent_t r;
    rw_addr_t xh = line_at(2000, 3);

    // Tracker actions: wait without a holder, wait on a snoop, park on a
    // fabric request, park on an existing tracker
    r        = row(ST_IDLE);
    r.t_wait = 1'b1;
    write_row(ST_IDLE, EV_H_F_WB_M, r);
    expect_undef("t_wait without a holder", SRC_FAB_REQ, new_evt(EV_H_F_WB_M, line_at(2001, 3)),
                 tidx(ST_IDLE, EV_H_F_WB_M), NO_TRK, OQ_FAB_RSP, OP_ERR_RSP);

    preset_trk(h, 4'd6, xh, 1'b1);
    drive_inputs();
    write_row(4'd6, EV_H_L_SNPU, r);
    expect_undef("t_wait on a snoop", SRC_LNK_SNP, new_evt(EV_H_L_SNPU, xh),
                 tidx(4'd6, EV_H_L_SNPU), NO_TRK, OQ_LNK_RSP, OP_SNP_RSP);

    r        = row(ST_IDLE);
    r.t_park = 1'b1;
    write_row(4'd6, EV_H_F_WB_O, r);
    expect_undef("t_park on a fabric request", SRC_FAB_REQ, new_evt(EV_H_F_WB_O, xh),
                 tidx(4'd6, EV_H_F_WB_O), NO_TRK, OQ_FAB_RSP, OP_ERR_RSP);

    // An outbound tracker holds no victim slot, which is the all-ones value
    preset_trk(o, 4'd7, line_at(2002, 3), 1'b1);
    t_ent[o].vslot = '1;
    drive_inputs();
    write_row(4'd7, EV_H_L_COMP, r);
    expect_undef("t_park on an existing tracker", SRC_LNK_RSP, trk_evt(EV_H_L_COMP, o),
                 tidx(4'd7, EV_H_L_COMP), o, OQ_NONE, OP_COMP);

    // Filter: a way allocated for a fabric Evict, a set on an outbound
    // tracker, and the end of a victim on a snoop-to-peer entry
    r         = row(4'd1);
    r.t_alloc = 1'b1;
    r.sf_op   = SF_ALLOC;
    r.msg0    = tmsg(OQ_FAB_RSP, OP_COMP, MST_I, 0);
    write_row(ST_IDLE, EV_H_F_EVICT, r);
    expect_undef("SF_ALLOC on a fabric request", SRC_FAB_REQ,
                 new_evt(EV_H_F_EVICT, line_at(2003, 3)), tidx(ST_IDLE, EV_H_F_EVICT), NO_TRK,
                 OQ_FAB_RSP, OP_COMP);

    r       = row(4'd8);
    r.sf_op = SF_SET_S;
    write_row(4'd7, EV_H_L_OWNED, r);
    expect_undef("SF_SET_S on an outbound tracker", SRC_LNK_RSP, trk_evt(EV_H_L_OWNED, o),
                 tidx(4'd7, EV_H_L_OWNED), o, OQ_NONE, OP_COMP);

    preset_trk(so, 4'd9, line_at(2004, 3), 1'b1);
    drive_inputs();
    r       = row(4'd10);
    r.sf_op = SF_VICDONE;
    write_row(4'd9, EV_A_L_SNPRSP, r);
    expect_undef("SF_VICDONE on a snoop-to-peer entry", SRC_LNK_RSP, trk_evt(EV_A_L_SNPRSP, so),
                 tidx(4'd9, EV_A_L_SNPRSP), so, OQ_NONE, OP_COMP);

    // Victim slot data from an outbound tracker
    r      = row(4'd8);
    r.msg0 = tmsg(OQ_FAB_DAT, OP_COMP_DATA, MST_EVT, 3);
    write_row(4'd7, EV_H_L_COMPDATA, r);
    expect_undef("victim slot data from an outbound tracker", SRC_LNK_DAT,
                 trk_evt(EV_H_L_COMPDATA, o), tidx(4'd7, EV_H_L_COMPDATA), o, OQ_NONE, OP_COMP);

    // Queues outside the class: a request from a snoop or a response, a link
    // snoop from a response
    r      = row(ST_IDLE);
    r.msg0 = tmsg(OQ_LNK_REQ, OP_RD_SHARED, MST_EVT, 0);
    write_row(ST_IDLE, EV_H_L_SNPU, r);
    expect_undef("link request from a snoop", SRC_LNK_SNP, new_evt(EV_H_L_SNPU, line_at(2005, 3)),
                 tidx(ST_IDLE, EV_H_L_SNPU), NO_TRK, OQ_LNK_RSP, OP_SNP_RSP);

    r      = row(4'd8);
    r.msg0 = tmsg(OQ_LNK_SNP, OP_SNP_SHARED, MST_I, 0);
    write_row(4'd7, EV_H_L_ERR, r);
    expect_undef("link snoop from a response", SRC_LNK_RSP, trk_evt(EV_H_L_ERR, o),
                 tidx(4'd7, EV_H_L_ERR), o, OQ_NONE, OP_COMP);

    r      = row(4'd8);
    r.msg0 = tmsg(OQ_LNK_REQ, OP_WRITE_BACK, MST_EVT, 0);
    write_row(4'd7, EV_H_L_OWNED, r);
    expect_undef("link request from a response", SRC_LNK_RSP, trk_evt(EV_H_L_OWNED, o),
                 tidx(4'd7, EV_H_L_OWNED), o, OQ_NONE, OP_COMP);

    // Defined uses: SLOT_VFREE on a tracker without a victim slot frees
    // nothing, and a new request waits on a holder
    r         = row(4'd11);
    r.slot_op = SLOT_VFREE;
    write_row(4'd7, EV_H_L_STALE, r);
    n = trcs.size();
    push(SRC_LNK_RSP, trk_evt(EV_H_L_STALE, o));
    run(SETTLE);
    if (trcs.size() != n + 1) begin
      fail("SLOT_VFREE without a victim slot: transitions", "1", $sformatf("%0d", trcs.size() - n));
    end else if (trcs[n].rec.bad_row || trcs[n].rec.vslot_free || trcs[n].rec.slot_free ||
                 t_state[o] != 4'd11) begin
      fail("SLOT_VFREE without a victim slot", "row carried out to state 11, no slot freed",
           $sformatf("bad_row %b vslot_free %b slot_free %b state %0d", trcs[n].rec.bad_row,
           trcs[n].rec.vslot_free, trcs[n].rec.slot_free, t_state[o]));
    end

    r        = row(ST_IDLE);
    r.t_wait = 1'b1;
    r.save   = 1'b1;
    write_row(4'd6, EV_H_F_RDS, r);
    n = trcs.size();
    push(SRC_FAB_REQ, new_evt(EV_H_F_RDS, xh));
    run(SETTLE);
    if (trcs.size() != n + 1 || trcs[n].rec.bad_row || c_queue[h].size() != 1)
      fail("t_wait with a holder", "one waiter on the holder", $sformatf(
           "%0d waiters", c_queue[h].size()));
    if (n_err != 11) fail("error reports", "11", $sformatf("%0d", n_err));
  endtask

  // Reset in mid-stream, then an event in the first cycle after reset
  task automatic test_reset();
    for (int t = 0; t < 8; t++) preset_trk(t, 4'd1, line_at(1900 + t, 1), 1'b1);
    drive_inputs();
    for (int t = 0; t < 8; t++) push(SRC_LNK_RSP, trk_evt(EV_H_L_COMP, t));
    run(3);
    rst_n = 1'b0;
    run(RESET_CYCLES);
    stand_in_reset();
    drive_inputs();
    rst_n = 1'b1;
    preset_trk(3, 4'd1, line_at(1950, 1), 1'b1);
    drive_inputs();
    push(SRC_LNK_RSP, trk_evt(EV_H_L_COMP, 3));
    drive_inputs();
    run(SETTLE);
    if (trcs.size() != 1) fail("transitions after reset", "1", $sformatf("%0d", trcs.size()));
    expect_trc(3, 0, tidx(4'd1, EV_H_L_COMP));
    expect_no_error();
  endtask

  // A woken or resent event against the queue rule of the class that select
  // checked. The wake is raised on the snoop port or as a resend, and the
  // row either runs with its one message or runs as an invalid row.
  task automatic expect_wake_row(string what, int t, bit snp_port, rw_tidx_t key, bit undef,
                                 rw_oq_e q, rw_op_e op);
    int err0 = n_err;
    int trc0 = trcs.size();
    int msg0 = msgs.size();
    if (snp_port) c_wsnp[t] = 1'b1;
    else c_wrsd[t] = 1'b1;
    drive_inputs();
    run(SETTLE);
    if (trcs.size() != trc0 + 1) begin
      fail({what, ": transitions"}, "1", $sformatf("%0d", trcs.size() - trc0));
      return;
    end
    if (trcs[trc0].rec.tidx != key)
      fail({what, ": key"}, $sformatf("%03h", key), $sformatf("%03h", trcs[trc0].rec.tidx));
    if (undef) begin
      if (n_err != err0 + 1 || last_err_code != BAD_ROW_CODE || last_err_tidx != key)
        fail({what, ": error report"}, $sformatf("one, code 15, index %03h", key), $sformatf(
             "%0d, code %0d, index %03h", n_err - err0, last_err_code, last_err_tidx));
      if (!trcs[trc0].rec.bad_row || msgs.size() != msg0)
        fail({what, ": execution"}, "invalid row, no message", $sformatf(
             "bad_row %b, %0d messages", trcs[trc0].rec.bad_row, msgs.size() - msg0));
    end else begin
      if (n_err != err0 || trcs[trc0].rec.bad_row)
        fail({what, ": execution"}, "row carried out, no error", $sformatf(
             "bad_row %b, %0d errors", trcs[trc0].rec.bad_row, n_err - err0));
      if (msgs.size() != msg0 + 1 || msgs[msg0].queue != oq_index(q) || msgs[msg0].msg.op != op)
        fail({what, ": message"}, $sformatf("op %0d on queue %0d", op, oq_index(q)),
             msgs.size() == msg0 + 1 ? $sformatf("op %0d on queue %0d", msgs[msg0].msg.op,
             msgs[msg0].queue) : $sformatf("%0d messages", msgs.size() - msg0));
    end
  endtask

  // Rows whose messages are undefined only for a woken or resent event
  task automatic test_undef_wakes();
    int       o  = 5;
    int       o2 = 6;
    int       si = SNP_IN_BASE + 1;
    int       it = ITRK_BASE + 1;
    rw_tent_t r;

    // Resends are request-class, so a request and a link snoop are defined
    preset_trk(o, 4'd7, line_at(2100, 3), 1'b1);
    r      = row(4'd7);
    r.msg0 = tmsg(OQ_LNK_REQ, OP_RD_SHARED, MST_EVT, 1);
    write_row(4'd7, EV_H_RESEND, r);
    expect_wake_row("link request from a resend", o, 1'b0, tidx(4'd7, EV_H_RESEND), 1'b0,
                    OQ_LNK_REQ, OP_RD_SHARED);

    preset_trk(o2, 4'd8, line_at(2101, 3), 1'b1);
    r      = row(4'd8);
    r.msg0 = tmsg(OQ_LNK_SNP, OP_SNP_SHARED, MST_I, 0);
    write_row(4'd8, EV_H_RESEND, r);
    expect_wake_row("link snoop from a resend", o2, 1'b0, tidx(4'd8, EV_H_RESEND), 1'b0,
                    OQ_LNK_SNP, OP_SNP_SHARED);

    // A woken snoop entry is snoop-class and may not push a request
    preset_trk(si, ST_IDLE, line_at(2102, 3), 1'b1);
    t_ent[si].code = EV_H_L_SNPU;
    r      = row(ST_IDLE);
    r.msg0 = tmsg(OQ_LNK_REQ, OP_RD_SHARED, MST_EVT, 0);
    write_row(ST_IDLE, EV_H_L_SNPU, r);
    expect_wake_row("link request from a woken snoop entry", si, 1'b1,
                    tidx(ST_IDLE, EV_H_L_SNPU), 1'b1, OQ_NONE, OP_COMP);

    // An inbound request woken on the snoop port replays its request
    preset_trk(it, ST_IDLE, line_at(2103, 3), 1'b1);
    t_ent[it].code = EV_A_L_RDS_NH;
    r      = row(ST_IDLE);
    r.msg0 = tmsg(OQ_FAB_REQ, OP_RD_SHARED, MST_EVT, 0);
    write_row(ST_IDLE, EV_A_L_RDS_NH, r);
    expect_wake_row("fabric request from a woken inbound request", it, 1'b1,
                    tidx(ST_IDLE, EV_A_L_RDS_NH), 1'b0, OQ_FAB_REQ, OP_RD_SHARED);

    if (n_err != 1) fail("error reports", "1", $sformatf("%0d", n_err));
  endtask

  // A link response or data header clears its tracker's response-arrived
  // flag whatever its row does, on a free tracker too. A fabric response
  // leaves the flag alone.
  task automatic expect_arr(string what, int t, bit arr, bit vld, rw_state_t st);
    if (t_arr[t] != arr) fail({what, ": response-arrived flag"}, $sformatf("%0d", arr), "other");
    if (t_vld[t] != vld) fail({what, ": tracker valid"}, $sformatf("%0d", vld), "other");
    if (t_state[t] != st)
      fail({what, ": tracker state"}, $sformatf("%0d", st), $sformatf("%0d", t_state[t]));
  endtask

  task automatic test_arr_clear();
    int o_bad = 7;
    int o_st = 8;
    int o_free = 9;
    int o_dat = 10;
    int o_fab = 11;
    int o_idle = 12;

    // Row not valid, so no state write
    preset_trk(o_bad, 4'd1, line_at(2200, 3), 1'b1);
    t_arr[o_bad] = 1'b1;
    push(SRC_LNK_RSP, trk_evt(EV_H_L_STALE, o_bad));
    run(SETTLE);
    expect_arr("Stale on a row that is not valid", o_bad, 1'b0, 1'b1, 4'd1);

    // Row that writes the state
    preset_trk(o_st, 4'd1, line_at(2201, 3), 1'b1);
    t_arr[o_st] = 1'b1;
    push(SRC_LNK_RSP, trk_evt(EV_H_L_COMP, o_st));
    run(SETTLE);
    expect_arr("Comp on a row that writes the state", o_st, 1'b0, 1'b1, 4'd3);

    // Row that frees the tracker, which then reads idle
    preset_trk(o_free, 4'd3, line_at(2202, 3), 1'b1);
    t_arr[o_free] = 1'b1;
    push(SRC_LNK_RSP, trk_evt(EV_H_L_STALE, o_free));
    run(SETTLE);
    expect_arr("Stale on a row that frees", o_free, 1'b0, 1'b0, ST_IDLE);

    // Data header on a row that is not valid
    preset_trk(o_dat, 4'd1, line_at(2203, 3), 1'b1);
    t_arr[o_dat] = 1'b1;
    push(SRC_LNK_DAT, trk_evt(EV_H_L_ERR, o_dat));
    run(SETTLE);
    expect_arr("data header on a row that is not valid", o_dat, 1'b0, 1'b1, 4'd1);

    // Fabric response on a row that is not valid
    preset_trk(o_fab, 4'd1, line_at(2204, 3), 1'b1);
    t_arr[o_fab] = 1'b1;
    push(SRC_FAB_RSP, trk_evt(EV_H_F_SNPRSP, o_fab));
    run(SETTLE);
    expect_arr("fabric response", o_fab, 1'b1, 1'b1, 4'd1);

    // Header that names a free tracker is keyed in state 0
    t_arr[o_idle] = 1'b1;
    push(SRC_LNK_RSP, trk_evt(EV_H_L_COMP, o_idle));
    run(SETTLE);
    expect_arr("Comp to a free tracker", o_idle, 1'b0, 1'b0, ST_IDLE);
    if (last_err_tidx != tidx(ST_IDLE, EV_H_L_COMP)) begin
      fail("Comp to a free tracker: error index", $sformatf("%03h", tidx(ST_IDLE, EV_H_L_COMP)),
           $sformatf("%03h", last_err_tidx));
    end

    if (n_err != 4) fail("error reports", "4", $sformatf("%0d", n_err));
  endtask

  // EV_A_F_ERR from the local home runs its row, but the same code from a
  // link header that does not fit an inbound tracker runs as a row that is
  // not valid and keeps the tracker for the local home's answer
  task automatic test_lnk_agent_err();
    int       t_lnk = ITRK_BASE + 2;
    int       t_fab = ITRK_BASE + 3;
    rw_tent_t r;

    r         = row(ST_IDLE);
    r.t_free  = 1'b1;
    r.slot_op = SLOT_FREE;
    write_row(4'd1, EV_A_F_ERR, r);

    preset_trk(t_lnk, 4'd1, line_at(2300, 3), 1'b1);
    t_arr[t_lnk] = 1'b1;
    push(SRC_LNK_RSP, trk_evt(EV_A_F_ERR, t_lnk));
    run(SETTLE);
    expect_arr("link header with the agent error code", t_lnk, 1'b0, 1'b1, 4'd1);
    if (n_err != 1 || last_err_code != BAD_ROW_CODE) begin
      fail("link header with the agent error code: error report", "one, code 15", $sformatf(
           "%0d, code %0d", n_err, last_err_code));
    end

    preset_trk(t_fab, 4'd1, line_at(2301, 3), 1'b1);
    push(SRC_FAB_RSP, trk_evt(EV_A_F_ERR, t_fab));
    run(SETTLE);
    expect_arr("fabric error response", t_fab, 1'b0, 1'b0, ST_IDLE);
    if (n_err != 1) fail("error reports", "1", $sformatf("%0d", n_err));
  endtask

  // ---------------------------------------------------------------------------
  // Tests: resends after a state change
  // ---------------------------------------------------------------------------

  // First transition of a tracker at an index
  function automatic int trc_key_of(int t, rw_tidx_t key);
    foreach (trcs[i]) begin
      if (int'(trcs[i].rec.trk) == t && trcs[i].rec.tidx == key) return i;
    end
    return NO_TRK;
  endfunction

  function automatic int count_msgs(rw_oq_e q);
    int n = 0;
    foreach (msgs[i]) if (msgs[i].queue == oq_index(q)) n++;
    return n;
  endfunction

  task automatic expect_moved_end(string what, int t, rw_state_t from);
    int i = trc_key_of(t, tidx(ST_IDLE, EV_H_RESEND));
    if (i == NO_TRK) begin
      fail({what, ": moved resend"}, $sformatf("index %03h", tidx(ST_IDLE, EV_H_RESEND)), "none");
      return;
    end
    if (trc_key_of(t, tidx(4'd14, EV_H_RESEND)) != NO_TRK || trc_key_of(t, tidx(from, EV_H_RESEND)
        ) != NO_TRK)
      fail({what, ": resend row"}, "only the state 0 row", "a row of another state");
    if (!trcs[i].rec.trk_free || !trcs[i].rec.slot_free)
      fail({what, ": tracker and slot"}, "both freed", $sformatf(
           "trk_free %b slot_free %b", trcs[i].rec.trk_free, trcs[i].rec.slot_free));
    if (t_vld[t] || c_act[t]) fail({what, ": lock"}, "tracker free and lock released", "kept");
  endtask

  // A timeout moves an outbound tracker to another state while its resend
  // waits in the conflict unit, or after select took the resend. The
  // resend then runs the state 0 row and gives the tracker back. A resend
  // whose tracker keeps its state, and one of an inbound tracker, run in
  // the state that the tracker then has.
  task automatic test_resend_moved();
    int       o1 = 4;
    int       o2 = 5;
    int       o3 = 6;
    int       o4 = 7;
    int       it = ITRK_BASE + 2;
    int       wb0;
    rw_tent_t r;

    r      = row(4'd14);
    r.msg0 = tmsg(OQ_FAB_RSP, OP_ERR_RSP, MST_PSN, 0);
    write_row(4'd1, EV_H_TIMEOUT, r);
    write_row(4'd13, EV_H_TIMEOUT, row(4'd13));
    r      = row(4'd1);
    r.msg0 = tmsg(OQ_LNK_REQ, OP_RD_SHARED, MST_EVT, 1);
    write_row(4'd1, EV_H_RESEND, r);
    r      = row(4'd14);
    r.msg0 = tmsg(OQ_LNK_REQ, OP_WRITE_BACK, MST_EVT, 0);
    write_row(4'd14, EV_H_RESEND, r);
    write_row(4'd13, EV_H_RESEND, r);
    r         = row(ST_IDLE);
    r.t_free  = 1'b1;
    r.slot_op = SLOT_FREE;
    write_row(ST_IDLE, EV_H_RESEND, r);
    r      = row(4'd9);
    r.save = 1'b1;
    write_row(4'd6, EV_A_F_COMPDATA, r);
    r      = row(4'd10);
    r.msg0 = tmsg(OQ_FAB_REQ, OP_WRITE_BACK, MST_M, 1);
    write_row(4'd9, EV_A_RESEND, r);

    // Resend waiting for request-queue room when the timeout moves its tracker
    preset_trk(o1, 4'd1, line_at(2200, 4), 1'b1);
    c_wrsd[o1] = 1'b1;
    oq_afull[oq_index(OQ_FAB_REQ)] = 1'b1;
    to_q.push_back(o1);
    drive_inputs();
    run(SETTLE);
    expect_trc(o1, 0, tidx(4'd1, EV_H_TIMEOUT));
    if (!c_mvd[o1]) fail("pending resend", "marked moved", "not marked");
    if (!c_wrsd[o1]) fail("resend", "held for room", "taken");
    wb0 = count_msgs(OQ_LNK_REQ);
    oq_afull = '0;
    drive_inputs();
    run(SETTLE);
    expect_moved_end("pending resend", o1, 4'd1);

    // Resend taken in the cycle after the timeout, marked by lookup
    preset_trk(o2, 4'd1, line_at(2201, 4), 1'b1);
    c_wrsd[o2] = 1'b1;
    to_q.push_back(o2);
    drive_inputs();
    run(SETTLE);
    expect_trc(o2, 0, tidx(4'd1, EV_H_TIMEOUT));
    expect_moved_end("taken resend", o2, 4'd1);
    if (count_msgs(OQ_LNK_REQ) != wb0) fail("link requests", "none", "sent");

    // A resend of a tracker whose state stays runs in that state
    preset_trk(o3, 4'd13, line_at(2202, 4), 1'b1);
    c_wrsd[o3] = 1'b1;
    to_q.push_back(o3);
    drive_inputs();
    run(SETTLE);
    expect_trc(o3, 0, tidx(4'd13, EV_H_TIMEOUT));
    expect_trc(o3, 1, tidx(4'd13, EV_H_RESEND));
    if (count_msgs(OQ_LNK_REQ) != wb0 + 1) fail("link request of state 13", "one", "none");

    // An unmoved resend runs its own state's row
    preset_trk(o4, 4'd1, line_at(2203, 4), 1'b1);
    c_wrsd[o4] = 1'b1;
    drive_inputs();
    run(SETTLE);
    expect_trc(o4, 0, tidx(4'd1, EV_H_RESEND));

    // An inbound tracker keeps its resend across a state change
    preset_trk(it, 4'd6, line_at(2204, 4), 1'b1);
    t_ent[it].vslot = rw_slot_t'(40 % N_SLOT);
    c_wrsd[it] = 1'b1;
    oq_afull[oq_index(OQ_FAB_REQ)] = 1'b1;
    push(SRC_FAB_DAT, trk_evt(EV_A_F_COMPDATA, it));
    drive_inputs();
    run(SETTLE);
    oq_afull = '0;
    drive_inputs();
    run(SETTLE);
    expect_trc(it, 0, tidx(4'd6, EV_A_F_COMPDATA));
    expect_trc(it, 1, tidx(4'd9, EV_A_RESEND));
    if (c_mvd[it]) fail("inbound resend", "not marked moved", "marked");
    expect_no_error();
  endtask

  // An event that ran as an invalid row left its line's holder alone
  task automatic expect_holder_kept(string what, int h, rw_state_t st);
    if (!t_vld[h] || t_state[h] != st)
      fail({what, ": holder"}, $sformatf("valid in state %0d", st), $sformatf(
           "valid %b state %0d", t_vld[h], t_state[h]));
    if (c_queue[h].size() != 0) fail({what, ": holder's retry queue"}, "empty", $sformatf(
                                     "%0d waiters", c_queue[h].size()));
    foreach (c_on[p]) begin
      if (c_on[p] == h) fail({what, ": park"}, "none", $sformatf("tracker %0d on %0d", p, h));
    end
  endtask

  // New events with undefined opcodes run as invalid rows whatever their
  // key finds, and meet none of the cases that depend on the holder. Each
  // key is given a valid row that would act for the holder or for the
  // fabric's error answer.
  task automatic test_err_new();
    int        h  = 3;
    int        hi = 4;
    int        ow = ITRK_BASE + 3;
    int        ha = ITRK_BASE + 4;
    rw_addr_t  xa = line_at(2200, 3);
    rw_addr_t  xb = line_at(2201, 3);
    rw_addr_t  xc = line_at(2202, 3);
    rw_addr_t  xd = line_at(2203, 3);
    rw_sfway_t w;
    rw_tent_t  r;

    // The holder's error answer in H_RD, as shipped
    r         = row(ST_IDLE);
    r.msg0    = tmsg(OQ_FAB_RSP, OP_ERR_RSP, MST_PSN, 0);
    r.t_free  = 1'b1;
    r.slot_op = SLOT_FREE;
    write_row(4'd1, EV_H_L_ERR, r);
    preset_trk(h, 4'd1, xa, 1'b1);
    drive_inputs();
    expect_undef("undefined link snoop of a held line", SRC_LNK_SNP, new_evt(EV_H_L_ERR, xa),
                 tidx(4'd1, EV_H_L_ERR), NO_TRK, OQ_LNK_RSP, OP_SNP_RSP);
    expect_holder_kept("undefined link snoop of a held line", h, 4'd1);

    // A free line's key, and a holder in state 0 that a request would wait on
    r      = row(ST_IDLE);
    r.msg0 = tmsg(OQ_FAB_RSP, OP_COMP, MST_I, 0);
    write_row(ST_IDLE, EV_A_F_ERR, r);
    expect_undef("undefined fabric request of a free line", SRC_FAB_REQ,
                 new_evt(EV_A_F_ERR, line_at(2204, 3)), tidx(ST_IDLE, EV_A_F_ERR), NO_TRK,
                 OQ_FAB_RSP, OP_ERR_RSP);
    preset_trk(hi, ST_IDLE, xb, 1'b1);
    drive_inputs();
    expect_undef("undefined fabric request behind a holder in state 0", SRC_FAB_REQ,
                 new_evt(EV_A_F_ERR, xb), tidx(ST_IDLE, EV_A_F_ERR), NO_TRK, OQ_FAB_RSP,
                 OP_ERR_RSP);
    expect_holder_kept("undefined fabric request behind a holder in state 0", hi, ST_IDLE);

    // A link request of a back-invalidation victim's line
    preset_trk(ow, 4'd5, line_at(2205, 3), 1'b1);
    sf_touch(addr_set(xc));
    w                       = none_way;
    w.tag                   = addr_tag(xc);
    w.st                    = FST_S;
    w.pend                  = 1'b1;
    w.owner                 = OWNER_W'(ow - ITRK_BASE);
    sf_set[addr_set(xc)][1] = w;
    drive_inputs();
    expect_undef("undefined link request of a pending way", SRC_LNK_REQ, new_evt(EV_A_F_ERR, xc),
                 tidx(ST_IDLE, EV_A_F_ERR), NO_TRK, OQ_LNK_DAT, OP_COMP_DATA);
    expect_holder_kept("undefined link request of a pending way", ow, 4'd5);

    // A fabric snoop of a line whose holder has its response arrived
    r         = row(ST_IDLE);
    r.msg0    = tmsg(OQ_LNK_RSP, OP_ERR_RSP, MST_PSN, 0);
    r.sf_op   = SF_SET_I;
    r.t_free  = 1'b1;
    r.slot_op = SLOT_FREE;
    write_row(4'd2, EV_A_F_ERR, r);
    preset_trk(ha, 4'd2, xd, 1'b1);
    t_arr[ha] = 1'b1;
    drive_inputs();
    expect_undef("undefined fabric snoop of a line with an arrived response", SRC_FAB_SNP,
                 new_evt(EV_A_F_ERR, xd), tidx(4'd2, EV_A_F_ERR), NO_TRK, OQ_FAB_RSP,
                 OP_SNP_RSP);
    expect_holder_kept("undefined fabric snoop of a line with an arrived response", ha, 4'd2);

    if (n_err != 5) fail("error reports", "5", $sformatf("%0d", n_err));
  endtask

  // A new snoop with an undefined opcode is answered at once, even while
  // its holder's wake is pending, and is never parked on it
  task automatic test_err_woke();
    int       h = SNP_IN_BASE + 2;
    rw_addr_t x = line_at(2210, 2);
    rw_evt_t  e;
    int       bad                  [$];
    int       rsp                  [$];
    preset_trk(h, ST_IDLE, x, 1'b1);
    t_ent[h].code = EV_H_L_SNPS;
    c_wsnp[h]     = 1'b1;
    e             = new_evt(EV_H_L_ERR, x);
    e.peer_trk    = LTRK_W'(7);
    push(SRC_LNK_SNP, e);
    drive_inputs();
    run(4 * SETTLE);
    foreach (trcs[i]) begin
      if (int'(trcs[i].rec.trk) != h && trcs[i].rec.addr == x) bad.push_back(i);
    end
    foreach (msgs[i]) begin
      if (msgs[i].queue == oq_index(OQ_LNK_RSP) && msgs[i].msg.dst_trk == LTRK_W'(7)) rsp.push_back(i);
    end
    if (bad.size() != 1 || !trcs[bad[0]].rec.bad_row ||
        rw_ecode_e'(trcs[bad[0]].rec.tidx[ECODE_W-1:0]) != EV_H_L_ERR)
      fail("undefined snoop beside a pending wake", "one invalid row, no park", $sformatf(
           "%0d transitions", bad.size()));
    if (rsp.size() != 1 || msgs[rsp[0]].msg.op != OP_SNP_RSP)
      fail("answer to the undefined snoop", "one SnpRsp", $sformatf("%0d messages", rsp.size()));
    if (n_err != 1 || last_err_code != BAD_ROW_CODE)
      fail("error reports", "one, code 15", $sformatf("%0d, code %0d", n_err, last_err_code));
  endtask

  // A link response or data header with the agent-side error code is
  // dropped, while the fabric's error answer runs its row
  task automatic test_err_misfit();
    int       it = ITRK_BASE + 1;
    int       so = SNP_OUT_BASE + 1;
    int       n;
    rw_tent_t r;

    r         = row(ST_IDLE);
    r.msg0    = tmsg(OQ_LNK_RSP, OP_ERR_RSP, MST_PSN, 0);
    r.sf_op   = SF_SET_I;
    r.t_free  = 1'b1;
    r.slot_op = SLOT_FREE;
    write_row(4'd1, EV_A_F_ERR, r);
    preset_trk(it, 4'd1, line_at(2220, 3), 1'b1);
    preset_trk(so, 4'd1, line_at(2221, 3), 1'b1);
    drive_inputs();

    expect_undef("misfit link response to an inbound request", SRC_LNK_RSP,
                 trk_evt(EV_A_F_ERR, it), tidx(4'd1, EV_A_F_ERR), it, OQ_NONE, OP_COMP);
    expect_undef("misfit link data to an inbound request", SRC_LNK_DAT, trk_evt(EV_A_F_ERR, it),
                 tidx(4'd1, EV_A_F_ERR), it, OQ_NONE, OP_COMP);
    expect_undef("misfit link response to a snoop-to-peer entry", SRC_LNK_RSP,
                 trk_evt(EV_A_F_ERR, so), tidx(4'd1, EV_A_F_ERR), so, OQ_NONE, OP_COMP);

    n = trcs.size();
    push(SRC_FAB_RSP, trk_evt(EV_A_F_ERR, it));
    run(SETTLE);
    if (trcs.size() != n + 1 || trcs[n].rec.bad_row || !trcs[n].rec.trk_free || t_vld[it])
      fail("fabric ErrRsp to an inbound request", "its row carried out, tracker freed",
           trcs.size() == n + 1 ? $sformatf("bad_row %b trk_free %b", trcs[n].rec.bad_row,
           trcs[n].rec.trk_free) : $sformatf("%0d transitions", trcs.size() - n));
    if (n_err != 3) fail("error reports", "3", $sformatf("%0d", n_err));
  endtask

  // After peer loss an undefined fabric request of a free line gets the
  // peer-lost completion without a log entry, and one of a held line is
  // completed at once as an invalid row instead of waiting for the lock
  task automatic test_err_plost();
    int       h  = 3;
    rw_addr_t xa = line_at(2230, 3);
    int       msg0;
    rw_tent_t r;

    r         = row(ST_IDLE);
    r.msg0    = tmsg(OQ_FAB_RSP, OP_ERR_RSP, MST_PSN, 0);
    r.t_free  = 1'b1;
    r.slot_op = SLOT_FREE;
    write_row(4'd1, EV_A_F_ERR, r);
    preset_trk(h, 4'd1, xa, 1'b1);
    peer_lost = 1'b1;
    drive_inputs();

    msg0 = msgs.size();
    push(SRC_FAB_REQ, new_evt(EV_A_F_ERR, line_at(2231, 3)));
    run(SETTLE);
    if (n_err != 0) fail("undefined fabric request of a free line: error reports", "none",
                         $sformatf("%0d", n_err));
    if (msgs.size() != msg0 + 1 || msgs[msg0].queue != oq_index(OQ_FAB_RSP) ||
        msgs[msg0].msg.op != OP_ERR_RSP)
      fail("undefined fabric request of a free line: completion", "ErrRsp", $sformatf(
           "%0d messages", msgs.size() - msg0));

    expect_undef("undefined fabric request of a held line", SRC_FAB_REQ, new_evt(EV_A_F_ERR, xa),
                 tidx(4'd1, EV_A_F_ERR), NO_TRK, OQ_FAB_RSP, OP_ERR_RSP);
    expect_holder_kept("undefined fabric request of a held line", h, 4'd1);
  endtask

  // One new fabric snoop and the messages it sends
  task automatic expect_snoop_answer(string what, rw_addr_t a, rw_tidx_t key, bit row_run,
                                     rw_oq_e q, rw_op_e op, bit poison);
    int trc0 = trcs.size();
    int msg0 = msgs.size();
    push(SRC_FAB_SNP, new_evt(EV_A_F_SNPS, a));
    run(SETTLE);
    if (trcs.size() != trc0 + 1) begin
      fail({what, ": transitions"}, "1", $sformatf("%0d", trcs.size() - trc0));
      return;
    end
    if (trcs[trc0].rec.tidx != key || ((trcs[trc0].rec.tent != '0) != row_run) ||
        trcs[trc0].rec.bad_row || trcs[trc0].rec.sf_wr)
      fail({what, ": key"}, $sformatf("%03h, %s, no filter write", key, row_run ? "row" : "hardware"),
           $sformatf("%03h, row %0b, bad_row %0b, sf_wr %0b", trcs[trc0].rec.tidx,
           trcs[trc0].rec.tent != '0, trcs[trc0].rec.bad_row, trcs[trc0].rec.sf_wr));
    if (msgs.size() != msg0 + 1 || msgs[msg0].queue != oq_index(q) || msgs[msg0].msg.op != op ||
        msgs[msg0].msg.poison != poison)
      fail({what, ": answer"}, $sformatf("op %0d poison %0b on queue %0d", op, poison, oq_index(q)),
           msgs.size() == msg0 + 1 ? $sformatf("op %0d poison %0b on queue %0d", msgs[msg0].msg.op,
           msgs[msg0].msg.poison, msgs[msg0].queue) : $sformatf("%0d messages", msgs.size() - msg0));
    for (int t = SNP_OUT_BASE; t < SNP_OUT_BASE + N_SNP_OUT; t++) begin
      if (t_vld[t]) fail({what, ": snoop-to-peer entry"}, "none kept", $sformatf("%0d", t));
    end
  endtask

  // While the peer-absent input is high, a local snoop is answered as
  // after peer loss on an exclusive hit: poisoned SnpRspData, nothing on
  // the link, no entry kept, no log. The swept filter shows the line
  // invalid. With the input low the row of the filter state answers,
  // whether the link is down or up. The register block clears the input
  // when the link comes up, which the bench does in its place.
  task automatic test_absent_snoop();
    rw_addr_t x = line_at(2240, 3);

    lnk_up = 1'b0;
    rst_n  = 1'b0;
    stand_in_reset();
    drive_inputs();
    repeat (RESET_CYCLES) @(posedge clk);
    #1;
    rst_n = 1'b1;
    en    = 1'b1;
    run(SETTLE);

    expect_snoop_answer("snoop with the link down and the window closed", x, tidx(
                        ST_IDLE, rw_ecode_e'(EV_A_F_SNPS + FST_I)), 1'b1, OQ_FAB_RSP, OP_SNP_RSP,
                        1'b0);
    peer_absent = 1'b1;
    run(2);

    expect_snoop_answer("snoop before the link is up", x,
                        tidx(ST_IDLE, rw_ecode_e'(EV_A_F_SNPS + FST_E)), 1'b0, OQ_FAB_DAT,
                        OP_SNP_RSP_DATA, 1'b1);
    expect_snoop_answer("second snoop before the link is up", x,
                        tidx(ST_IDLE, rw_ecode_e'(EV_A_F_SNPS + FST_E)), 1'b0, OQ_FAB_DAT,
                        OP_SNP_RSP_DATA, 1'b1);

    lnk_up      = 1'b1;
    peer_absent = 1'b0;
    run(2);
    expect_snoop_answer("snoop after the link came up", x,
                        tidx(ST_IDLE, rw_ecode_e'(EV_A_F_SNPS + FST_I)), 1'b1, OQ_FAB_RSP,
                        OP_SNP_RSP, 1'b0);
    lnk_up = 1'b0;
    run(2);
    expect_snoop_answer("snoop after the link fell again", x,
                        tidx(ST_IDLE, rw_ecode_e'(EV_A_F_SNPS + FST_I)), 1'b1, OQ_FAB_RSP,
                        OP_SNP_RSP, 1'b0);
    foreach (msgs[i]) begin
      if (msgs[i].queue >= oq_index(OQ_LNK_REQ))
        fail("link messages", "none", $sformatf("op %0d on queue %0d", msgs[i].msg.op, msgs[i].queue));
    end
    expect_no_error();
  endtask

  // ---------------------------------------------------------------------------
  // Tests: filter state from the saved grant
  // ---------------------------------------------------------------------------

  // The BackInv answer of a victim whose request's data came first sends the
  // saved grant and writes the line over the pending way in that state
  // (microarchitecture specification, section 4.3). The answer itself
  // carries state I, so only the saved state can give the expected one.
  task automatic vic_grant(string what, int t, rw_addr_t x, rw_cst_e saved, rw_fst_e exp_st);
    rw_addr_t  y  = line_at(int'(addr_set(x)), 90);
    int        wy = 3;
    int        msg0;
    int        trc0;
    rw_sfway_t w;
    rw_evt_t   e;
    int        m;

    vic_preset(t, 4'd8, x, y, wy, '1, saved);
    drive_inputs();

    msg0  = msgs.size();
    trc0  = trcs.size();
    e     = trk_evt(EV_A_L_SNPRSP, t);
    e.cst = CST_I;
    push(SRC_LNK_RSP, e);
    run(SETTLE);

    if (trcs.size() != trc0 + 1 || trcs[trc0].rec.bad_row || !trcs[trc0].rec.sf_wr)
      fail({what, ": transition"}, "one row with a filter write", trcs.size() == trc0 + 1 ?
           $sformatf("bad_row %b sf_wr %b", trcs[trc0].rec.bad_row, trcs[trc0].rec.sf_wr) :
           $sformatf("%0d transitions", trcs.size() - trc0));
    w = sf_set[addr_set(x)][wy];
    if (w.tag != addr_tag(x) || w.st != exp_st || w.pend || w.pin)
      fail({what, ": filter way"}, $sformatf("line x in state %0d, not pending, unpinned", exp_st),
           $sformatf("own tag %b state %0d pend %b pin %b", w.tag == addr_tag(x), w.st, w.pend,
                     w.pin));
    m = NO_TRK;
    for (int i = msg0; i < msgs.size(); i++) begin
      if (msgs[i].queue == oq_index(OQ_LNK_DAT) && msgs[i].msg.op == OP_COMP_DATA) m = i;
    end
    if (m == NO_TRK || msgs[m].msg.cst != saved)
      fail({what, ": grant"}, $sformatf("link CompData in state %0d", saved),
           m == NO_TRK ? "none" : $sformatf("state %0d", msgs[m].msg.cst));
  endtask

  task automatic test_sf_set_trk();
    int       so = SNP_OUT_BASE + 2;
    rw_tent_t r;

    r        = row(ST_IDLE);
    r.msg0   = tmsg(OQ_LNK_DAT, OP_COMP_DATA, MST_TRK, 0);
    r.sf_op  = SF_SET_TRK;
    r.sf_pin = 1'b0;
    r.wake   = 1'b1;
    write_row(4'd8, EV_A_L_SNPRSP, r);

    // A shared grant is recorded shared, and an exclusive or modified one
    // exclusive
    vic_grant("saved S grant", ITRK_BASE + 5, line_at(2400, 3), CST_S, FST_S);
    vic_grant("saved E grant", ITRK_BASE + 6, line_at(2401, 3), CST_E, FST_E);
    vic_grant("saved M grant", ITRK_BASE + 7, line_at(2402, 3), CST_M, FST_E);
    expect_no_error();

    // A snoop-to-peer entry and a new link request hold no saved grant
    preset_trk(so, 4'd9, line_at(2403, 3), 1'b1);
    drive_inputs();
    r       = row(ST_IDLE);
    r.sf_op = SF_SET_TRK;
    write_row(4'd9, EV_A_L_SNPRSP, r);
    expect_undef("SF_SET_TRK on a snoop-to-peer entry", SRC_LNK_RSP, trk_evt(EV_A_L_SNPRSP, so),
                 tidx(4'd9, EV_A_L_SNPRSP), so, OQ_NONE, OP_COMP);

    r         = row(4'd1);
    r.t_alloc = 1'b1;
    r.slot_op = SLOT_KEEP;
    r.sf_op   = SF_SET_TRK;
    r.msg0    = tmsg(OQ_FAB_REQ, OP_RD_UNIQUE, MST_EVT, 0);
    write_row(ST_IDLE, rw_ecode_e'(EV_A_L_RDU + FST_I), r);
    expect_undef("SF_SET_TRK on a new link request", SRC_LNK_REQ,
                 new_evt(EV_A_L_RDU, line_at(2404, 3)),
                 tidx(ST_IDLE, rw_ecode_e'(EV_A_L_RDU + FST_I)), NO_TRK, OQ_LNK_DAT, OP_COMP_DATA);
  endtask

  // ---------------------------------------------------------------------------
  // Tests: victim data after peer loss
  // ---------------------------------------------------------------------------

  // One victim-slot message of an inbound tracker, from its own event or from
  // a snoop of its victim under t_hold
  task automatic expect_vic_data(string what, int src, rw_evt_t e, rw_op_e op, rw_slot_t vs,
                                 bit poison);
    int msg0 = msgs.size();
    int trc0 = trcs.size();
    int m = NO_TRK;

    push(src, e);
    run(SETTLE);
    if (trcs.size() != trc0 + 1 || trcs[trc0].rec.bad_row)
      fail({what, ": transition"}, "one valid row",
           trcs.size() == trc0 + 1 ? "row not valid" : $sformatf(
           "%0d transitions", trcs.size() - trc0));
    for (int i = msg0; i < msgs.size(); i++) begin
      if (msgs[i].queue == oq_index(OQ_FAB_DAT) && msgs[i].msg.op == op) m = i;
    end
    if (m == NO_TRK) begin
      fail({what, ": message"}, $sformatf("op %0d on the fabric data queue", op), "none");
      return;
    end
    if (msgs[m].msg.poison != poison || msgs[m].msg.lslot != vs || !msgs[m].msg.dat_vld)
      fail({what, ": data"}, $sformatf("poison %0b from slot %0d", poison, vs), $sformatf(
           "poison %0b from slot %0d, dat_vld %0b",
           msgs[m].msg.poison,
           msgs[m].msg.lslot,
           msgs[m].msg.dat_vld
           ));
    if (poison && (trcs[trc0].rec.vslot_free || msgs[m].msg.free_after))
      fail({what, ": victim slot"}, "no free", "a free of the slot given back at peer loss");
  endtask

  // A tracker that gave back its victim slot at peer loss sends its victim
  // data poisoned as blank beats, and one that holds the slot sends it
  // (microarchitecture specification, section 4.2)
  task automatic test_vic_lost();
    int       t = ITRK_BASE + 8;
    int       v = ITRK_BASE + 9;
    int       o = ITRK_BASE + 10;
    rw_slot_t vs = rw_slot_t'(44 % N_SLOT);
    rw_slot_t no_slot = '1;
    rw_addr_t y = line_at(2500, 3);
    rw_tent_t r;

    r         = row(4'd1);
    r.msg0    = tmsg(OQ_FAB_DAT, OP_WR_DATA, MST_M, 3);
    r.sf_op   = SF_VICDONE;
    r.slot_op = SLOT_VFREE;
    write_row(4'd7, EV_A_F_WRGO, r);

    preset_trk(t, 4'd7, line_at(2501, 3), 1'b1);
    t_ent[t].vslot = no_slot;
    t_ent[t].vtag  = addr_tag(y);
    drive_inputs();
    expect_vic_data("WrData of a lost victim", SRC_FAB_RSP, trk_evt(EV_A_F_WRGO, t), OP_WR_DATA,
                    no_slot, 1'b1);

    preset_trk(v, 4'd7, line_at(2502, 3), 1'b1);
    t_ent[v].vslot = vs;
    t_ent[v].vtag  = addr_tag(y);
    drive_inputs();
    expect_vic_data("WrData of an answered victim", SRC_FAB_RSP, trk_evt(EV_A_F_WRGO, v),
                    OP_WR_DATA, vs, 1'b0);

    // A snoop of the victim takes the way's owner as holder and reads the
    // owner's victim slot
    r        = row(4'd3);
    r.msg0   = tmsg(OQ_FAB_DAT, OP_SNP_RSP_DATA, MST_I, 3);
    r.t_free = 1'b1;
    r.t_hold = 1'b1;
    write_row(4'd6, rw_ecode_e'(EV_A_F_SNPS + FST_E), r);
    vic_preset(o, 4'd6, line_at(2503, 3), y, 2, no_slot, CST_I);
    drive_inputs();
    expect_vic_data("snoop of a lost victim", SRC_FAB_SNP, new_evt(EV_A_F_SNPS, y), OP_SNP_RSP_DATA,
                    no_slot, 1'b1);
    if (t_state[o] != 4'd3)
      fail("snoop of a lost victim: owner state", "3", $sformatf("%0d", t_state[o]));
    expect_no_error();
  endtask

  // A snoop answered from the holder's victim slot frees the slot after its
  // read, so the holder's later rows free nothing and its WrData in state I
  // reads no slot (microarchitecture specification, sections 4.2 and 5)
  task automatic test_vic_snooped();
    int       o = ITRK_BASE + 11;
    rw_slot_t vs = rw_slot_t'(45 % N_SLOT);
    rw_slot_t no_slot = '1;
    rw_addr_t y = line_at(2600, 3);
    rw_tent_t r;
    int       msg0;
    int       trc0;
    int       out0;
    int       m = NO_TRK;

    r         = row(4'd3);
    r.msg0    = tmsg(OQ_FAB_DAT, OP_SNP_RSP_DATA, MST_I, 3);
    r.t_free  = 1'b1;
    r.t_hold  = 1'b1;
    r.slot_op = SLOT_VFREE;
    write_row(4'd6, rw_ecode_e'(EV_A_F_SNPS + FST_E), r);
    r         = row(4'd1);
    r.msg0    = tmsg(OQ_FAB_DAT, OP_WR_DATA, MST_I, 3);
    r.slot_op = SLOT_VFREE;
    write_row(4'd3, EV_A_F_WRGO, r);

    vic_preset(o, 4'd6, line_at(2601, 3), y, 2, vs, CST_I);
    drive_inputs();

    // Snoop of the victim
    msg0 = msgs.size();
    trc0 = trcs.size();
    out0 = slots_out;
    push(SRC_FAB_SNP, new_evt(EV_A_F_SNPS, y));
    run(SETTLE);
    for (int i = msg0; i < msgs.size(); i++) begin
      if (msgs[i].queue == oq_index(OQ_FAB_DAT) && msgs[i].msg.op == OP_SNP_RSP_DATA) m = i;
    end
    if (m == NO_TRK) begin
      fail("snoop of a victim: message", "SnpRspData on the fabric data queue", "none");
    end else if (msgs[m].msg.lslot != vs || !msgs[m].msg.free_after || msgs[m].msg.poison) begin
      fail("snoop of a victim: data", $sformatf("slot %0d freed after the read, no poison", vs),
           $sformatf("slot %0d, free_after %0b, poison %0b", msgs[m].msg.lslot,
                     msgs[m].msg.free_after, msgs[m].msg.poison));
    end
    if (trcs.size() != trc0 + 1 || !trcs[trc0].rec.vslot_free || trcs[trc0].rec.vslot_freed != vs)
      fail("snoop of a victim: trace", $sformatf("one record freeing victim slot %0d", vs),
           trcs.size() == trc0 + 1 ? $sformatf("vslot_free %0b of slot %0d",
           trcs[trc0].rec.vslot_free, trcs[trc0].rec.vslot_freed) :
           $sformatf("%0d records", trcs.size() - trc0));
    if (slots_out != out0)
      fail("snoop of a victim: commit frees", "none, the read frees the slot",
           $sformatf("%0d", out0 - slots_out));
    if (t_ent[o].vslot != no_slot || t_state[o] != 4'd3)
      fail("snoop of a victim: owner", "no victim slot, state 3",
           $sformatf("victim slot %0d, state %0d", t_ent[o].vslot, t_state[o]));

    // The owner's stale WrData
    trc0 = trcs.size();
    expect_vic_data("stale WrData after the snoop", SRC_FAB_RSP, trk_evt(EV_A_F_WRGO, o),
                    OP_WR_DATA, no_slot, 1'b0);
    if (trcs.size() == trc0 + 1 && trcs[trc0].rec.vslot_free)
      fail("stale WrData after the snoop: victim slot", "no free",
           $sformatf("free of slot %0d", trcs[trc0].rec.vslot_freed));
    if (slots_out != out0)
      fail("stale WrData after the snoop: commit frees", "none",
           $sformatf("%0d", out0 - slots_out));
    expect_no_error();
  endtask

  // After peer loss a new snoop of a pending victim is still keyed on the
  // way's owner, so its row answers it from the victim slot and the owner
  // learns that the data is gone (microarchitecture specification, section
  // 3.4)
  task automatic test_vic_lost_snoop();
    int       o = ITRK_BASE + 12;
    rw_slot_t vs = rw_slot_t'(46 % N_SLOT);
    rw_addr_t y = line_at(2700, 3);
    rw_tent_t r;

    r         = row(4'd3);
    r.msg0    = tmsg(OQ_FAB_DAT, OP_SNP_RSP_DATA, MST_I, 3);
    r.t_free  = 1'b1;
    r.t_hold  = 1'b1;
    r.slot_op = SLOT_VFREE;
    write_row(4'd7, rw_ecode_e'(EV_A_F_SNPS + FST_E), r);

    vic_preset(o, 4'd7, line_at(2701, 3), y, 2, vs, CST_I);
    peer_lost = 1'b1;
    drive_inputs();

    expect_snoop_answer("snoop of a pending victim after peer loss", y,
                        tidx(4'd7, rw_ecode_e'(EV_A_F_SNPS + FST_E)), 1'b1, OQ_FAB_DAT,
                        OP_SNP_RSP_DATA, 1'b0);
    if (t_state[o] != 4'd3 || t_ent[o].vslot != '1)
      fail("snoop of a pending victim after peer loss: owner", "state 3, no victim slot",
           $sformatf("state %0d, victim slot %0d", t_state[o], t_ent[o].vslot));
    expect_no_error();
  endtask

  // ---------------------------------------------------------------------------
  // Tests: local home errors of a victim owner, shipped rows
  // ---------------------------------------------------------------------------

  // One ErrRsp of the local home for an inbound tracker, with or without a
  // pending victim way whose slot was given back at peer loss. The fabric
  // answers a request once, so the row must take the answer and log it. A
  // tracker whose victim still waits for its answer keeps its tracker and
  // goes on with the victim, and every other one is freed by it
  // (microarchitecture specification, section 4.4).
  task automatic expect_vic_err(string what, int t, rw_state_t st, int set, bit victim, bit kept);
    rw_addr_t x = line_at(set, 3);
    int       trc0;
    int       err0;

    if (victim) begin
      vic_preset(t, st, x, line_at(set, 91), 1, '1, CST_I);
    end else begin
      preset_trk(t, st, x, 1'b1);
      sf_touch(addr_set(x));
    end
    drive_inputs();

    trc0 = trcs.size();
    err0 = n_err;
    push(SRC_FAB_RSP, trk_evt(EV_A_F_ERR, t));
    run(SETTLE);
    if (trcs.size() <= trc0 || trcs[trc0].rec.tidx != tidx(st, EV_A_F_ERR)) begin
      fail({what, ": transition"}, $sformatf("one at %03h", tidx(st, EV_A_F_ERR)), $sformatf(
           "%0d", trcs.size() - trc0));
      return;
    end
    if (trcs[trc0].rec.bad_row || (trcs[trc0].rec.trk_free != !kept))
      fail({what, ": row"}, kept ? "a defined row that keeps the tracker" :
           "a defined row that frees the tracker", $sformatf(
           "bad_row %b trk_free %b, state %0d",
           trcs[trc0].rec.bad_row,
           trcs[trc0].rec.trk_free,
           t_state[t]
           ));
    if (n_err != err0 + 1 || last_err_code != 4'd4)
      fail({what, ": error report"}, "one, ERR_FABRIC (4)", $sformatf(
           "%0d, code %0d", n_err - err0, last_err_code));
  endtask

  // Shipped image, so that the rows checked are the ones the table carries
  task automatic test_vic_lost_err();
    load_shipped();

    // A_RD takes the error of its read
    expect_vic_err("ErrRsp of the read in A_RD", ITRK_BASE + 1, 4'd1, 2600, 1'b0, 1'b0);

    // A_RD_V, and after peer loss A_RD_VR, still wait for the request's
    // CompData and then for the victim's WriteBack. A_DV_G waits for WrGo.
    expect_vic_err("ErrRsp of the read in A_RD_V", ITRK_BASE + 2, 4'd5, 2601, 1'b1, 1'b1);
    expect_vic_err("ErrRsp of the read in A_RD_VR", ITRK_BASE + 3, 4'd6, 2602, 1'b1, 1'b1);
    expect_vic_err("ErrRsp of the WriteBack in A_DV_G", ITRK_BASE + 6, 4'd10, 2605, 1'b1, 1'b1);

    // A snoop took the victim data before the WriteBack was sent, so A_RD_VX
    // has nothing left to wait for. A_GR_X has passed its grant on and takes
    // the error of its stale WriteBack.
    expect_vic_err("ErrRsp of the read in A_RD_VX", ITRK_BASE + 5, 4'd3, 2604, 1'b1, 1'b0);
    expect_vic_err("ErrRsp of the stale WriteBack in A_GR_X", ITRK_BASE + 4, 4'd7, 2603, 1'b0,
                   1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Tests: snoops of a pending victim after peer loss, shipped rows
  // ---------------------------------------------------------------------------

  // Inbound tracker t in state st whose victim y waits in way 1 of its set.
  // A victim slot of '1 is one given back at peer loss.
  function automatic rw_addr_t vic_owner(int t, rw_state_t st, int set, rw_slot_t vs,
                                         rw_cst_e saved);
    rw_addr_t y = line_at(set, 91);

    vic_preset(t, st, line_at(set, 3), y, 1, vs, saved);
    return y;
  endfunction

  // A snoop of the victim answered from the owner's victim slot
  task automatic expect_vic_snoop(string what, int o, rw_state_t st, int set, rw_slot_t vs,
                                  bit poison, rw_state_t owner_nxt);
    rw_addr_t y;
    int       trc0;

    y = vic_owner(o, st, set, vs, CST_E);
    drive_inputs();
    trc0 = trcs.size();
    expect_vic_data(what, SRC_FAB_SNP, new_evt(EV_A_F_SNPS, y), OP_SNP_RSP_DATA, vs, poison);
    if (trcs.size() > trc0 && trcs[trc0].rec.tidx != tidx(st, rw_ecode_e'(EV_A_F_SNPS + FST_E)))
      fail({what, ": key"}, $sformatf("%03h", tidx(st, rw_ecode_e'(EV_A_F_SNPS + FST_E))),
           $sformatf("%03h", trcs[trc0].rec.tidx));
    if (t_state[o] != owner_nxt)
      fail({what, ": owner state"}, $sformatf("%0d", owner_nxt), $sformatf("%0d", t_state[o]));
  endtask

  // After peer loss, and while the peer is absent, a new snoop of a pending
  // victim is keyed on the way's owner as before the loss (interface
  // specification, section 9.2, protocol specification, section 7.2). An
  // answered victim gives its data and its WriteBack ends stale, a victim
  // given back at the loss gives poison, and an owner that has not yet
  // taken its peer-lost event parks the snoop. An owner whose WriteBack is
  // at the home passes its grant on in the same row (protocol
  // specification, section 4.5).
  task automatic test_vic_plost_snoop();
    rw_slot_t no_slot = '1;
    rw_addr_t y;
    int       d = ITRK_BASE + 14;
    int       trc0;
    int       msg0;

    load_shipped();
    peer_lost = 1'b1;

    expect_vic_snoop("answered victim, WriteBack at the home", ITRK_BASE + 10, 4'd10, 2700,
                     rw_slot_t'(40 % N_SLOT), 1'b0, 4'd7);
    expect_vic_snoop("answered victim, WriteBack to be sent", ITRK_BASE + 11, 4'd9, 2701,
                     rw_slot_t'(41 % N_SLOT), 1'b0, 4'd4);
    expect_vic_snoop("answered victim before the read's data", ITRK_BASE + 12, 4'd6, 2702,
                     rw_slot_t'(42 % N_SLOT), 1'b0, 4'd3);
    expect_vic_snoop("victim lost before its answer", ITRK_BASE + 13, 4'd9, 2703, no_slot,
                     1'b1, 4'd4);

    // The owner's peer-lost event has not run, so the snoop parks on it
    y = vic_owner(d, 4'd8, 2704, rw_slot_t'(43 % N_SLOT), CST_E);
    drive_inputs();
    trc0 = trcs.size();
    msg0 = msgs.size();
    push(SRC_FAB_SNP, new_evt(EV_A_F_SNPS, y));
    run(SETTLE);
    if (trcs.size() != trc0 + 1 || trcs[trc0].rec.bad_row ||
        trcs[trc0].rec.tidx != tidx(4'd8, rw_ecode_e'(EV_A_F_SNPS + FST_E)))
      fail("snoop of a victim not yet answered: key", $sformatf(
           "one row at %03h", tidx(4'd8, rw_ecode_e'(EV_A_F_SNPS + FST_E))),
           trcs.size() == trc0 + 1 ? $sformatf("%03h, bad_row %0b", trcs[trc0].rec.tidx,
           trcs[trc0].rec.bad_row) : $sformatf("%0d transitions", trcs.size() - trc0));
    if (msgs.size() != msg0)
      fail("snoop of a victim not yet answered: messages", "none parked", $sformatf(
           "%0d", msgs.size() - msg0));
    if (t_state[d] != 4'd8)
      fail("snoop of a victim not yet answered: owner state", "8", $sformatf("%0d", t_state[d]));

    // The window of an absent peer closes when the link comes up
    peer_lost   = 1'b0;
    lnk_up      = 1'b0;
    run(2);
    peer_absent = 1'b1;
    expect_vic_snoop("answered victim while the peer is absent", ITRK_BASE + 15, 4'd10, 2705,
                     rw_slot_t'(45 % N_SLOT), 1'b0, 4'd7);
    expect_no_error();
  endtask

  // ---------------------------------------------------------------------------
  // Tests: local home error of a victim's WriteBack, shipped rows
  // ---------------------------------------------------------------------------

  // An ErrRsp in A_DV_G answers the victim's WriteBack. The victim is
  // finished without WrData, the error is logged, and the grant saved with
  // the read's data goes to the peer on the resend (microarchitecture
  // specification, section 4.4).
  task automatic expect_wb_err(string what, int t, rw_state_t st, int set);
    rw_slot_t vs = rw_slot_t'((set + 7) % N_SLOT);
    int       trc0;
    int       msg0;
    int       err0;
    int       i;
    bit       grant;
    rw_evt_t  e;

    void'(vic_owner(t, st, set, vs, CST_E));
    drive_inputs();
    trc0    = trcs.size();
    msg0    = msgs.size();
    err0    = n_err;
    e       = trk_evt(EV_A_F_ERR, t);
    e.id    = bridge_id(vs, rw_trk_t'(t));
    e.cst   = CST_I;
    e.poison = 1'b1;
    push(SRC_FAB_RSP, e);
    run(SETTLE);

    i = trc_of(t, 0);
    if (i == NO_TRK || i < trc0 || trcs[i].rec.bad_row || trcs[i].rec.tidx != tidx(st, EV_A_F_ERR))
      fail({what, ": row"}, $sformatf("a defined row at %03h", tidx(st, EV_A_F_ERR)),
           i == NO_TRK ? "none" : $sformatf("%03h, bad_row %0b", trcs[i].rec.tidx,
           trcs[i].rec.bad_row));
    if (n_err != err0 + 1 || last_err_code != 4'd4)
      fail({what, ": error report"}, "one, ERR_FABRIC (4)", $sformatf(
           "%0d, code %0d", n_err - err0, last_err_code));
    if (sf_set[addr_set(t_ent[t].addr)][1].pend)
      fail({what, ": victim way"}, "finished", "still pending");
    grant = 1'b0;
    for (int m = msg0; m < msgs.size(); m++) begin
      if (msgs[m].msg.op == OP_WR_DATA)
        fail({what, ": WrData"}, "none", $sformatf("on queue %0d", msgs[m].queue));
      if (msgs[m].queue == oq_index(OQ_LNK_DAT) && msgs[m].msg.op == OP_COMP_DATA &&
          msgs[m].msg.cst == CST_E && !msgs[m].msg.poison)
        grant = 1'b1;
    end
    if (!grant) fail({what, ": grant"}, "CompData E on the link", "none");
    expect_trc(t, 1, tidx(4'd11, EV_A_RESEND));
  endtask

  // A granted tracker whose stale WriteBack the home answers with ErrRsp
  // has nothing left to send. It logs the error and frees itself and its
  // line (protocol specification, section 4.5).
  task automatic expect_stale_wb_err(string what, int t, int set);
    rw_addr_t x = line_at(set, 3);
    int       trc0;
    int       msg0;
    int       err0;
    int       out0;
    int       i;
    rw_evt_t  e;

    preset_trk(t, 4'd7, x, 1'b1);
    t_ent[t].vslot = '1;
    t_ent[t].slot  = '1;
    drive_inputs();
    trc0     = trcs.size();
    msg0     = msgs.size();
    err0     = n_err;
    out0     = slots_out;
    e        = trk_evt(EV_A_F_ERR, t);
    e.id     = bridge_id(rw_slot_t'((set + 7) % N_SLOT), rw_trk_t'(t));
    e.cst    = CST_I;
    e.poison = 1'b1;
    push(SRC_FAB_RSP, e);
    run(SETTLE);

    i = trc_of(t, 0);
    if (i == NO_TRK || i < trc0 || trcs[i].rec.bad_row || trcs[i].rec.tidx != tidx(4'd7, EV_A_F_ERR)
        || !trcs[i].rec.trk_free)
      fail({what, ": row"}, $sformatf("a defined row at %03h that frees the tracker", tidx(
           4'd7, EV_A_F_ERR)), i == NO_TRK ? "none" : $sformatf(
           "%03h, bad_row %0b, trk_free %0b", trcs[i].rec.tidx, trcs[i].rec.bad_row,
           trcs[i].rec.trk_free));
    if (n_err != err0 + 1 || last_err_code != 4'd4)
      fail({what, ": error report"}, "one, ERR_FABRIC (4)", $sformatf(
           "%0d, code %0d", n_err - err0, last_err_code));
    if (msgs.size() != msg0)
      fail({what, ": messages"}, "none", $sformatf("%0d, first op %0d", msgs.size() - msg0,
           msgs[msg0].msg.op));
    if (t_vld[t] || c_act[t])
      fail({what, ": end"}, "tracker and line lock free", $sformatf("tracker %0b, lock %0b",
           t_vld[t], c_act[t]));
    if (slots_out != out0)
      fail({what, ": slot frees"}, "none, both slots were given back before",
           $sformatf("%0d", out0 - slots_out));
  endtask

  task automatic test_vic_err_wb();
    load_shipped();

    expect_wb_err("ErrRsp of the WriteBack in A_DV_G", ITRK_BASE + 16, 4'd10, 2710);
    expect_stale_wb_err("ErrRsp of the stale WriteBack in A_GR_X", ITRK_BASE + 17, 2711);
  endtask

  // ---------------------------------------------------------------------------
  // Tests: filter way of a snoop completed for a lost peer
  // ---------------------------------------------------------------------------

  // One new fabric snoop completed without a row, its answer and whether
  // it wrote the filter
  task automatic expect_plost_snoop(string what, rw_ecode_e code, rw_addr_t a, rw_oq_e q,
                                    rw_op_e op, bit poison, bit sf_write);
    int trc0 = trcs.size();
    int msg0 = msgs.size();
    int err0 = n_err;

    push(SRC_FAB_SNP, new_evt(code, a));
    run(SETTLE);
    if (trcs.size() != trc0 + 1) begin
      fail({what, ": transitions"}, "1", $sformatf("%0d", trcs.size() - trc0));
      return;
    end
    if (trcs[trc0].rec.tent != '0 || trcs[trc0].rec.bad_row || trcs[trc0].rec.sf_wr != sf_write)
      fail({what, ": completion"}, $sformatf("hardware, sf_wr %0b", sf_write), $sformatf(
           "row %0b, bad_row %0b, sf_wr %0b", trcs[trc0].rec.tent != '0, trcs[trc0].rec.bad_row,
           trcs[trc0].rec.sf_wr));
    if (msgs.size() != msg0 + 1 || msgs[msg0].queue != oq_index(q) || msgs[msg0].msg.op != op ||
        msgs[msg0].msg.poison != poison || msgs[msg0].msg.cst != CST_I)
      fail({what, ": answer"}, $sformatf("op %0d state I poison %0b on queue %0d", op, poison,
           oq_index(q)), msgs.size() == msg0 + 1 ? $sformatf(
           "op %0d state %0d poison %0b on queue %0d", msgs[msg0].msg.op, msgs[msg0].msg.cst,
           msgs[msg0].msg.poison, msgs[msg0].queue) : $sformatf("%0d messages",
           msgs.size() - msg0));
    if (n_err != err0) fail({what, ": error reports"}, "none", $sformatf("%0d", n_err - err0));
  endtask

  function automatic rw_sfway_t sf_line(rw_addr_t a, rw_fst_e st);
    rw_sfway_t w = none_way;
    w.tag   = addr_tag(a);
    w.st    = st;
    w.owner = OWNER_W'(3);
    return w;
  endfunction

  task automatic expect_way(string what, rw_addr_t a, int way, rw_sfway_t exp);
    rw_sfway_t w = sf_set[addr_set(a)][way];
    if (w != exp)
      fail({what, ": way"}, $sformatf("tag %0h state %0d pin %0b pend %0b owner %0d", exp.tag,
           exp.st, exp.pin, exp.pend, exp.owner), $sformatf(
           "tag %0h state %0d pin %0b pend %0b owner %0d", w.tag, w.st, w.pin, w.pend, w.owner));
  endtask

  // After peer loss a snoop that hits a line in S, O or E is answered at
  // once and the home then records the bridge invalid, so the way is left
  // invalid as by the peer-lost rows of SO_SNP. A miss writes nothing. A
  // pending way stays with its owner, and while the peer is absent the
  // swept filter is not written (protocol specification, section 7.2,
  // microarchitecture specification, section 4.4).
  task automatic test_plost_snoop_way();
    int        o  = ITRK_BASE + 20;
    rw_addr_t  xe = line_at(2800, 3);
    rw_addr_t  xo = line_at(2801, 3);
    rw_addr_t  xs = line_at(2802, 3);
    rw_addr_t  xm = line_at(2800, 5);
    rw_addr_t  xa = line_at(2803, 3);
    rw_addr_t  xb = line_at(2803, 6);
    rw_addr_t  y;
    rw_sfway_t w;
    rw_sfway_t pend_way;

    sf_touch(addr_set(xe));
    sf_touch(addr_set(xo));
    sf_touch(addr_set(xs));
    sf_touch(addr_set(xa));
    sf_set[addr_set(xe)][1] = sf_line(xe, FST_E);
    sf_set[addr_set(xo)][0] = sf_line(xo, FST_O);
    sf_set[addr_set(xs)][2] = sf_line(xs, FST_S);
    sf_set[addr_set(xa)][0] = sf_line(xb, FST_E);
    y                       = vic_owner(o, 4'd8, 2804, rw_slot_t'(48 % N_SLOT), CST_E);
    pend_way                = sf_set[addr_set(y)][1];
    peer_lost               = 1'b1;
    drive_inputs();

    // Hits in each valid state
    expect_plost_snoop("exclusive hit after peer loss", EV_A_F_SNPS, xe, OQ_FAB_DAT,
                       OP_SNP_RSP_DATA, 1'b1, 1'b1);
    w    = sf_line(xe, FST_E);
    w.st = FST_I;
    expect_way("exclusive hit after peer loss", xe, 1, w);
    expect_plost_snoop("owned hit after peer loss", EV_A_F_SNPU, xo, OQ_FAB_DAT, OP_SNP_RSP_DATA,
                       1'b1, 1'b1);
    w    = sf_line(xo, FST_O);
    w.st = FST_I;
    expect_way("owned hit after peer loss", xo, 0, w);
    expect_plost_snoop("shared hit after peer loss", EV_A_F_SNPS, xs, OQ_FAB_RSP, OP_SNP_RSP, 1'b0,
                       1'b1);
    w    = sf_line(xs, FST_S);
    w.st = FST_I;
    expect_way("shared hit after peer loss", xs, 2, w);

    // Misses, the dropped line among them
    expect_plost_snoop("second snoop of the dropped line", EV_A_F_SNPS, xe, OQ_FAB_RSP, OP_SNP_RSP,
                       1'b0, 1'b0);
    expect_plost_snoop("miss after peer loss", EV_A_F_SNPS, xm, OQ_FAB_RSP, OP_SNP_RSP, 1'b0, 1'b0);

    // An undefined opcode is not keyed on the victim's owner, and its
    // completion leaves the pending way as it was
    expect_plost_snoop("undefined snoop of a pending way", EV_A_F_ERR, y, OQ_FAB_DAT,
                       OP_SNP_RSP_DATA, 1'b1, 1'b0);
    expect_way("undefined snoop of a pending way", y, 1, pend_way);
    if (t_state[o] != 4'd8)
      fail("undefined snoop of a pending way: owner state", "8", $sformatf("%0d", t_state[o]));

    // The window of an absent peer answers every snoop with poison
    peer_lost = 1'b0;
    lnk_up    = 1'b0;
    run(2);
    peer_absent = 1'b1;
    drive_inputs();
    expect_plost_snoop("miss while the peer is absent", EV_A_F_SNPS, xa, OQ_FAB_DAT,
                       OP_SNP_RSP_DATA, 1'b1, 1'b0);
    expect_way("miss while the peer is absent", xa, 0, sf_line(xb, FST_E));
  endtask

  // ---------------------------------------------------------------------------
  // Tests: victim lost with the link, by its filter state, shipped rows
  // ---------------------------------------------------------------------------

  // First transition of tracker t at or after record n
  function automatic int trc_from(int t, int n);
    for (int k = n; k < trcs.size(); k++) begin
      if (int'(trcs[k].rec.trk) == t) return k;
    end
    return NO_TRK;
  endfunction

  task automatic offer_peer_lost(int t);
    itrk_pl_vld = 1'b1;
    itrk_pl_trk = rw_trk_t'(t);
    run(2 * SETTLE);
    if (itrk_pl_vld) fail("peer-lost offer", "taken", "still offered");
  endtask

  // Eight lines of one set, all in filter state st, with the victim pointer
  // at way 0. A link RdShared of a ninth line x then takes way 0 as its
  // victim and sends its BackInv. Returns the inbound tracker it will take.
  function automatic int vic_fill(int set, rw_fst_e st);
    rw_sfway_t w;
    sf_touch(rw_set_t'(set));
    for (int i = 0; i < SF_WAYS; i++) begin
      w                         = none_way;
      w.tag                     = addr_tag(line_at(set, 100 + i));
      w.st                      = st;
      sf_set[rw_set_t'(set)][i] = w;
    end
    sf_ptr = 0;
    return free_trk(KIND_ITRK);
  endfunction

  task automatic vic_request(string what, int t, int set);
    rw_addr_t x = line_at(set, 3);
    int       msg0 = msgs.size();
    bit       binv = 1'b0;
    rw_evt_t  e;

    e           = new_evt(EV_A_L_RDS, x);
    e.peer_trk  = LTRK_W'(7);
    e.peer_slot = LSLOT_W'(9);
    push(SRC_LNK_REQ, e);
    run(SETTLE);
    for (int i = msg0; i < msgs.size(); i++) begin
      if (msgs[i].queue == oq_index(OQ_LNK_SNP) && msgs[i].msg.op == OP_BACK_INV &&
          msgs[i].msg.addr == line_at(set, 100))
        binv = 1'b1;
    end
    if (!t_vld[t] || t_state[t] != 4'd5 || !binv || !sf_set[rw_set_t'(set)][0].pend)
      fail({what, ": victim taken"}, "tracker in A_RD_V, BackInv of way 0, way pending",
           $sformatf("valid %0b state %0d BackInv %0b pending %0b", t_vld[t], t_state[t], binv,
                     sf_set[rw_set_t'(set)][0].pend));
  endtask

  // The peer-lost event of tracker t in state st is keyed on key and sends
  // no WriteBack and no WrData
  task automatic vic_plost(string what, int t, rw_state_t st, rw_tidx_t key, bit wb);
    int msg0 = msgs.size();
    int trc0 = trcs.size();
    int i;
    bit seen_wb = 1'b0;

    if (t_state[t] != st)
      fail({what, ": state before the loss"}, $sformatf("%0d", st), $sformatf("%0d", t_state[t]));
    offer_peer_lost(t);
    i = trc_from(t, trc0);
    if (i == NO_TRK || trcs[i].rec.bad_row || trcs[i].rec.tidx != key)
      fail({what, ": peer-lost key"}, $sformatf("a defined row at %03h", key),
           i == NO_TRK ? "no transition" : $sformatf("%03h, bad_row %0b", trcs[i].rec.tidx,
           trcs[i].rec.bad_row));
    for (int k = msg0; k < msgs.size(); k++) begin
      if ((msgs[k].queue == oq_index(OQ_FAB_REQ) && msgs[k].msg.op == OP_WRITE_BACK) ||
          (msgs[k].queue == oq_index(OQ_FAB_DAT) && msgs[k].msg.op == OP_WR_DATA))
        seen_wb = 1'b1;
    end
    if (seen_wb != wb)
      fail({what, ": victim WriteBack"}, wb ? "sent" : "none", seen_wb ? "sent" : "none");
  endtask

  // The link transmitter drops the grant after the loss and releases the
  // tracker, which sends the parked CompAck to the home
  task automatic vic_release(string what, int t, int msg0);
    int      m = NO_TRK;
    int      park0 = n_park;
    rw_rel_t r;

    for (int k = msg0; k < msgs.size(); k++) begin
      if (msgs[k].queue == oq_index(OQ_LNK_DAT) && msgs[k].msg.op == OP_COMP_DATA &&
          msgs[k].msg.rel_vld && int'(msgs[k].msg.rel_trk) == t)
        m = k;
    end
    if (m == NO_TRK || t_frel[t] != FREL_ON_TX || t_state[t] != ST_IDLE) begin
      fail({what, ": grant"}, "link CompData carrying the release, tracker armed in state 0",
           $sformatf("message %0b, release %0d, state %0d", m != NO_TRK, t_frel[t], t_state[t]));
      return;
    end
    if (msgs[m].msg.cst != CST_S)
      fail({what, ": grant state"}, "S", $sformatf("%0d", msgs[m].msg.cst));
    r           = '0;
    r.trk       = rw_trk_t'(t);
    r.park_vld  = msgs[m].msg.park_vld;
    r.park_node = msgs[m].msg.park_node;
    r.park_id   = msgs[m].msg.park_id;
    rel_q.push_back(r);
    run(SETTLE);
    if (t_vld[t] || c_act[t] || n_park != park0 + 1)
      fail({what, ": end"}, "tracker and line lock free, CompAck sent", $sformatf(
           "tracker %0b, lock %0b, CompAcks %0d", t_vld[t], c_act[t], n_park - park0));
  endtask

  // A victim that the filter shows shared holds no dirty data, so its
  // peer-lost event is keyed as the clean BackInv answer and it is never
  // written back. One shown exclusive is written back with poisoned data.
  // The request's own line still ends with its grant, and the tracker, its
  // victim slot, the line lock and the way are given back (protocol
  // specification, section 7.2, interface specification, section 8).
  task automatic test_vic_lost_shared();
    int        t;
    int        s;
    int        msg0;
    int        trc0;
    int        i;
    rw_slot_t  vs;
    rw_sfway_t w;
    rw_evt_t   e;
    bit        rsp_clean;
    bit        rsp_data;

    load_shipped();

    // Shared victim, the request's data first (A_DV)
    t = vic_fill(2800, FST_S);
    vic_request("shared victim in A_DV", t, 2800);
    vs = t_ent[t].vslot;
    push(SRC_FAB_DAT, trk_evt(EV_A_F_COMPDATA, t));
    run(SETTLE);
    peer_lost = 1'b1;
    lnk_up    = 1'b0;
    msg0      = msgs.size();
    trc0      = trcs.size();
    vic_plost("shared victim in A_DV", t, 4'd8, tidx(4'd8, EV_A_L_SNPRSP), 1'b0);
    w = sf_set[rw_set_t'(2800)][0];
    if (w.tag != addr_tag(line_at(2800, 3)) || w.st != FST_S || w.pend || w.pin)
      fail("shared victim in A_DV: way", "line x shared, not pending, unpinned", $sformatf(
           "own tag %0b state %0d pend %0b pin %0b", w.tag == addr_tag(line_at(2800, 3)), w.st,
           w.pend, w.pin));
    i = trc_from(t, trc0);
    if (i == NO_TRK || !trcs[i].rec.vslot_free || trcs[i].rec.vslot_freed != vs)
      fail("shared victim in A_DV: victim slot", $sformatf("slot %0d freed", vs), "kept");
    vic_release("shared victim in A_DV", t, msg0);

    // Shared victim lost before the request's data (A_RD_V). A snoop of the
    // victim parked before the loss is woken by the clean finish and
    // answered as a miss.
    peer_lost = 1'b0;
    lnk_up    = 1'b1;
    t = vic_fill(2801, FST_S);
    vic_request("shared victim in A_RD_V", t, 2801);
    s    = free_trk(KIND_SNP_OUT);
    msg0 = msgs.size();
    push(SRC_FAB_SNP, new_evt(EV_A_F_SNPS, line_at(2801, 100)));
    run(SETTLE);
    if (!t_vld[s] || c_on[s] != t || msgs.size() != msg0)
      fail("snoop of a shared victim: park", $sformatf("parked on %0d, no message", t), $sformatf(
           "valid %0b on %0d, %0d messages", t_vld[s], c_on[s], msgs.size() - msg0));
    vs        = t_ent[t].vslot;
    peer_lost = 1'b1;
    lnk_up    = 1'b0;
    vic_plost("shared victim in A_RD_V", t, 4'd5, tidx(4'd5, EV_A_L_SNPRSP), 1'b0);
    w = sf_set[rw_set_t'(2801)][0];
    if (w.tag != addr_tag(line_at(2801, 3)) || w.st != FST_I || w.pend || !w.pin)
      fail("shared victim in A_RD_V: way", "line x invalid, pinned, not pending", $sformatf(
           "own tag %0b state %0d pend %0b pin %0b", w.tag == addr_tag(line_at(2801, 3)), w.st,
           w.pend, w.pin));
    if (t_state[t] != 4'd1)
      fail("shared victim in A_RD_V: state", "1", $sformatf("%0d", t_state[t]));
    rsp_clean = 1'b0;
    rsp_data  = 1'b0;
    for (int k = msg0; k < msgs.size(); k++) begin
      if (msgs[k].queue == oq_index(OQ_FAB_DAT) && msgs[k].msg.op == OP_SNP_RSP_DATA)
        rsp_data = 1'b1;
      if (msgs[k].queue == oq_index(OQ_FAB_RSP) && msgs[k].msg.op == OP_SNP_RSP &&
          !msgs[k].msg.poison && msgs[k].msg.cst == CST_I)
        rsp_clean = 1'b1;
    end
    if (!rsp_clean || rsp_data || t_vld[s])
      fail("snoop of a shared victim: answer", "SnpRsp I without poison, entry freed",
           $sformatf("SnpRsp I %0b, SnpRspData %0b, entry valid %0b", rsp_clean, rsp_data,
                     t_vld[s]));

    // The home's grant after the loss ends the read
    msg0 = msgs.size();
    trc0 = trcs.size();
    push(SRC_FAB_DAT, trk_evt(EV_A_F_COMPDATA, t));
    run(SETTLE);
    i = trc_from(t, trc0);
    if (i == NO_TRK || trcs[i].rec.tidx != tidx(4'd1, EV_A_F_COMPDATA) || trcs[i].rec.bad_row ||
        !trcs[i].rec.vslot_free || trcs[i].rec.vslot_freed != vs)
      fail("shared victim in A_RD_V: grant", $sformatf(
           "row at %03h freeing victim slot %0d", tidx(4'd1, EV_A_F_COMPDATA), vs),
           i == NO_TRK ? "none" : $sformatf("%03h, vslot_free %0b", trcs[i].rec.tidx,
           trcs[i].rec.vslot_free));
    w = sf_set[rw_set_t'(2801)][0];
    if (w.tag != addr_tag(line_at(2801, 3)) || w.st != FST_S || w.pend || w.pin)
      fail("shared victim in A_RD_V: way after the grant", "line x shared, unpinned", $sformatf(
           "own tag %0b state %0d pend %0b pin %0b", w.tag == addr_tag(line_at(2801, 3)), w.st,
           w.pend, w.pin));
    vic_release("shared victim in A_RD_V", t, msg0);

    // A shared victim answered before the loss takes its own read's
    // peer-lost row
    peer_lost = 1'b0;
    lnk_up    = 1'b1;
    t = vic_fill(2802, FST_S);
    vic_request("shared victim answered", t, 2802);
    e     = trk_evt(EV_A_L_SNPRSP, t);
    e.cst = CST_I;
    push(SRC_LNK_RSP, e);
    run(SETTLE);
    peer_lost = 1'b1;
    lnk_up    = 1'b0;
    vic_plost("shared victim answered", t, 4'd1, tidx(4'd1, EV_A_PEERLOST), 1'b0);

    // Exclusive victim, the request's data first: written back poisoned
    peer_lost = 1'b0;
    lnk_up    = 1'b1;
    t = vic_fill(2803, FST_E);
    vic_request("exclusive victim in A_DV", t, 2803);
    push(SRC_FAB_DAT, trk_evt(EV_A_F_COMPDATA, t));
    run(SETTLE);
    peer_lost = 1'b1;
    lnk_up    = 1'b0;
    vic_plost("exclusive victim in A_DV", t, 4'd8, tidx(4'd8, EV_A_PEERLOST), 1'b1);
    msg0 = msgs.size();
    e    = trk_evt(EV_A_F_WRGO, t);
    push(SRC_FAB_RSP, e);
    run(SETTLE);
    i = NO_TRK;
    for (int k = msg0; k < msgs.size(); k++) begin
      if (msgs[k].queue == oq_index(OQ_FAB_DAT) && msgs[k].msg.op == OP_WR_DATA) i = k;
    end
    if (i == NO_TRK || !msgs[i].msg.poison || msgs[i].msg.cst != CST_M)
      fail("exclusive victim in A_DV: WrData", "state M with poison", i == NO_TRK ? "none" :
           $sformatf("state %0d poison %0b", msgs[i].msg.cst, msgs[i].msg.poison));
  endtask

  // ---------------------------------------------------------------------------
  // Tests: local home answers of a read whose victim is pending, shipped rows
  // ---------------------------------------------------------------------------

  localparam rw_state_t ST_A_RD_VX = 4'd3;
  localparam rw_state_t ST_A_DV_X  = 4'd4;
  localparam rw_state_t ST_A_RD_V  = 4'd5;
  localparam rw_state_t ST_A_RD_VR = 4'd6;
  localparam rw_state_t ST_A_GR_X  = 4'd7;
  localparam rw_state_t ST_A_DV    = 4'd8;
  localparam rw_state_t ST_A_DV_R  = 4'd9;
  localparam rw_state_t ST_A_DV_G  = 4'd10;
  localparam rw_state_t ST_A_DV2   = 4'd11;

  localparam logic [LTRK_W-1:0] PEER_TRK = LTRK_W'(13);
  localparam logic [LSLOT_W-1:0] PEER_SLOT = LSLOT_W'(21);

  // A victim slot given back at peer loss or taken by a snoop's answer. The
  // WriteBack that the home may still hold names the slot it had.
  localparam rw_slot_t NO_SLOT_TB = '1;

  // One flow of an inbound tracker whose victim way is pending
  typedef struct {
    string    what;
    int       trk;
    rw_addr_t line;
    rw_slot_t slot;
    rw_slot_t vslot;
    int       msg0;
    int       trc0;
    int       err0;
    int       park0;
  } vic_flow_t;

  function automatic vic_flow_t vic_flow_start(string what, int t, rw_state_t st, int set,
                                               rw_slot_t vs, rw_cst_e saved);
    vic_flow_t f;

    void'(vic_owner(t, st, set, vs, saved));
    t_ent[t].peer_trk = PEER_TRK;
    f.what            = what;
    f.trk             = t;
    f.line            = t_ent[t].addr;
    f.slot            = t_ent[t].slot;
    f.vslot           = (vs == NO_SLOT_TB) ? rw_slot_t'(30 + set % 10) : vs;
    f.msg0            = msgs.size();
    f.trc0            = trcs.size();
    f.err0            = n_err;
    f.park0           = n_park;
    return f;
  endfunction

  // Local home answers, named by the ID of the read or of the victim's
  // WriteBack, and the peer's answers to the BackInv
  function automatic rw_evt_t home_err(vic_flow_t f, bit read);
    rw_evt_t e = trk_evt(EV_A_F_ERR, f.trk);
    e.id     = bridge_id(read ? f.slot : f.vslot, rw_trk_t'(f.trk));
    e.cst    = CST_I;
    e.poison = 1'b1;
    return e;
  endfunction

  function automatic rw_evt_t home_data(vic_flow_t f, bit poison);
    rw_evt_t e = trk_evt(EV_A_F_COMPDATA, f.trk);
    e.id     = bridge_id(f.slot, rw_trk_t'(f.trk));
    e.aux_id = rw_fid_t'(20'h3c3c3);
    e.cst    = CST_E;
    e.poison = poison;
    return e;
  endfunction

  function automatic rw_evt_t home_wrgo(vic_flow_t f);
    rw_evt_t e = trk_evt(EV_A_F_WRGO, f.trk);
    e.id  = bridge_id(f.vslot, rw_trk_t'(f.trk));
    e.cst = CST_I;
    return e;
  endfunction

  function automatic rw_evt_t peer_answer(vic_flow_t f, bit dirty);
    rw_evt_t e = trk_evt(dirty ? EV_A_L_SNPRSPDATA : EV_A_L_SNPRSP, f.trk);
    e.cst       = CST_I;
    e.dirty     = dirty;
    e.peer_trk  = LTRK_W'(2);
    e.peer_slot = '0;
    return e;
  endfunction

  // The flow's tracker ran the row at each key, in order, since its start
  task automatic expect_keys(vic_flow_t f, rw_tidx_t keys[$]);
    int    k = 0;
    string seen = "";
    for (int i = f.trc0; i < trcs.size(); i++) begin
      if (int'(trcs[i].rec.trk) != f.trk || trcs[i].rec.frel) continue;
      seen = {seen, $sformatf(" %03h%s", trcs[i].rec.tidx, trcs[i].rec.bad_row ? "(bad)" : "")};
      if (k < keys.size() && (trcs[i].rec.tidx != keys[k] || trcs[i].rec.bad_row)) begin
        fail($sformatf("%s: transition %0d", f.what, k), $sformatf("a defined row at %03h",
             keys[k]), $sformatf("%03h, bad_row %0b", trcs[i].rec.tidx, trcs[i].rec.bad_row));
      end
      k++;
    end
    if (k != keys.size())
      fail({f.what, ": transitions"}, $sformatf("%0d", keys.size()), $sformatf("%0d:%s", k, seen));
  endtask

  // Victim data written back to the home, none when want_slot is -1
  task automatic expect_wrdata(vic_flow_t f, int want_slot, bit poison);
    int n = 0;
    for (int i = f.msg0; i < msgs.size(); i++) begin
      if (msgs[i].queue != oq_index(OQ_FAB_DAT) || msgs[i].msg.op != OP_WR_DATA) continue;
      n++;
      if (int'(msgs[i].msg.lslot) != want_slot || msgs[i].msg.poison != poison)
        fail({f.what, ": WrData"}, $sformatf("slot %0d, poison %0b", want_slot, poison),
             $sformatf("slot %0d, poison %0b", msgs[i].msg.lslot, msgs[i].msg.poison));
    end
    if (n != ((want_slot < 0) ? 0 : 1))
      fail({f.what, ": WrData count"}, (want_slot < 0) ? "0" : "1", $sformatf("%0d", n));
  endtask

  // The end of the flow: exactly one completion to the peer, the line's
  // way written with the grant's state, the data slot freed, and the
  // tracker and its line given back by the release on transmission, or by
  // the completion's own row when it sends no grant and has nothing left
  // to wait for
  task automatic expect_flow_end(vic_flow_t f, bit granted, int errs, bit by_release = 1'b1);
    int        grants = 0;
    int        err_rsps = 0;
    int        acks = 0;
    int        carrier = NO_TRK;
    bit        freed = 1'b0;
    rw_sfway_t w;
    rw_rel_t   r;

    for (int i = f.msg0; i < msgs.size(); i++) begin
      rw_omsg_t m = msgs[i].msg;
      if (msgs[i].queue == oq_index(OQ_LNK_DAT) && m.op == OP_COMP_DATA) begin
        grants++;
        carrier = i;
        if (m.cst != CST_E || m.lslot != f.slot || !m.free_after)
          fail({f.what, ": grant"}, $sformatf("CompData E from slot %0d, freed after the read",
               f.slot), $sformatf("state %0d from slot %0d, free_after %0b", m.cst, m.lslot,
               m.free_after));
      end
      if (msgs[i].queue == oq_index(OQ_LNK_RSP) && m.op == OP_ERR_RSP) begin
        err_rsps++;
        carrier = i;
        if (!m.poison || m.dst_trk != PEER_TRK || m.dat_vld)
          fail({f.what, ": ErrRsp to the peer"}, $sformatf("poisoned, to peer tracker %0d",
               PEER_TRK), $sformatf("poison %0b, to %0d, dat_vld %0b", m.poison, m.dst_trk,
               m.dat_vld));
      end
      if (msgs[i].queue == oq_index(OQ_FAB_RSP) && m.op == OP_COMP_ACK) acks++;
      if (m.dat_vld && m.lslot == f.slot && !granted)
        fail({f.what, ": data slot"}, "never read, the home did not fill it",
             $sformatf("read by op %0d", m.op));
    end
    if (grants != (granted ? 1 : 0) || err_rsps != (granted ? 0 : 1))
      fail({f.what, ": completions to the peer"}, granted ? "one CompData" : "one ErrRsp",
           $sformatf("%0d CompData, %0d ErrRsp", grants, err_rsps));
    if (acks != 0) fail({f.what, ": CompAck sent at once"}, "none", $sformatf("%0d", acks));

    w = sf_set[addr_set(f.line)][1];
    if (w.pend || w.tag != addr_tag(f.line) || w.st != (granted ? FST_E : FST_I))
      fail({f.what, ": line's way"}, $sformatf("line %s, not pending", granted ? "E" : "I"),
           $sformatf("tag %0h state %0d pending %0b", w.tag, w.st, w.pend));

    for (int i = f.trc0; i < trcs.size(); i++) begin
      if (int'(trcs[i].rec.trk) == f.trk && trcs[i].rec.slot_free &&
          trcs[i].rec.slot_freed == f.slot)
        freed = 1'b1;
    end
    if (!freed && !(granted && carrier != NO_TRK && msgs[carrier].msg.free_after))
      fail({f.what, ": data slot"}, $sformatf("slot %0d freed", f.slot), "kept");

    if (n_err != f.err0 + errs || (errs != 0 && last_err_code != 4'd4))
      fail({f.what, ": error reports"}, $sformatf("%0d, ERR_FABRIC (4)", errs), $sformatf(
           "%0d, code %0d", n_err - f.err0, last_err_code));

    if (!by_release) begin
      if (carrier != NO_TRK && msgs[carrier].msg.rel_vld)
        fail({f.what, ": release"}, "none, the row frees the tracker",
             $sformatf("release of tracker %0d", msgs[carrier].msg.rel_trk));
      if (t_vld[f.trk] || c_act[f.trk])
        fail({f.what, ": tracker after the completion"}, "free, line released", $sformatf(
             "valid %0b, line held %0b", t_vld[f.trk], c_act[f.trk]));
      if (n_park != f.park0)
        fail({f.what, ": CompAck to the home"}, "none", $sformatf("%0d", n_park - f.park0));
      return;
    end
    if (carrier == NO_TRK || !msgs[carrier].msg.rel_vld ||
        int'(msgs[carrier].msg.rel_trk) != f.trk || t_frel[f.trk] != FREL_ON_TX) begin
      fail({f.what, ": release"}, "armed on the completion's transmission", t_frel[f.trk] ==
           FREL_ON_TX ? "no carrier" : $sformatf("frel %0d", t_frel[f.trk]));
      return;
    end
    if (msgs[carrier].msg.park_vld != granted)
      fail({f.what, ": parked CompAck"}, granted ? "one" : "none", $sformatf("%0b",
           msgs[carrier].msg.park_vld));

    // The link transmitter's release
    r           = '0;
    r.trk       = rw_trk_t'(f.trk);
    r.park_vld  = msgs[carrier].msg.park_vld;
    r.park_node = msgs[carrier].msg.park_node;
    r.park_id   = msgs[carrier].msg.park_id;
    rel_q.push_back(r);
    run(SETTLE);
    if (t_vld[f.trk] || c_act[f.trk])
      fail({f.what, ": tracker after the release"}, "free, line released", $sformatf(
           "valid %0b, line held %0b", t_vld[f.trk], c_act[f.trk]));
    if (n_park != f.park0 + (granted ? 1 : 0))
      fail({f.what, ": CompAck to the home"}, granted ? "one" : "none", $sformatf("%0d",
           n_park - f.park0));
  endtask

  // Before peer loss, from each state whose read is open with its victim
  // pending: the read's ErrRsp, then every answer that the victim can still
  // take (microarchitecture specification, section 4.4)
  task automatic test_vic_err_read();
    rw_slot_t  no_slot = '1;
    vic_flow_t f;
    int        t = ITRK_BASE + 18;

    load_shipped();

    // BackInv outstanding, clean answer
    f = vic_flow_start("A_RD_V, clean answer", t, ST_A_RD_V, 2800, rw_slot_t'(7), CST_E);
    drive_inputs();
    push(SRC_FAB_RSP, home_err(f, 1'b1));
    run(SETTLE);
    push(SRC_LNK_RSP, peer_answer(f, 1'b0));
    run(SETTLE);
    expect_keys(f, '{tidx(ST_A_RD_V, EV_A_F_ERR), tidx(ST_A_DV, EV_A_L_SNPRSP)});
    expect_wrdata(f, -1, 1'b0);
    expect_flow_end(f, 1'b0, 1);

    // BackInv outstanding, dirty answer written back
    f = vic_flow_start("A_RD_V, dirty answer", t + 1, ST_A_RD_V, 2801, rw_slot_t'(8), CST_E);
    drive_inputs();
    push(SRC_FAB_RSP, home_err(f, 1'b1));
    run(SETTLE);
    push(SRC_LNK_DAT, peer_answer(f, 1'b1));
    run(SETTLE);
    push(SRC_FAB_RSP, home_wrgo(f));
    run(SETTLE);
    expect_keys(f, '{tidx(ST_A_RD_V, EV_A_F_ERR), tidx(ST_A_DV, EV_A_L_SNPRSPDATA),
                     tidx(ST_A_DV_R, EV_A_RESEND), tidx(ST_A_DV_G, EV_A_F_WRGO),
                     tidx(ST_A_DV2, EV_A_RESEND)});
    expect_wrdata(f, 8, 1'b0);
    expect_flow_end(f, 1'b0, 1);

    // Victim answered dirty, its WriteBack sent by the resend of the ErrRsp
    f = vic_flow_start("A_RD_VR", t + 2, ST_A_RD_VR, 2802, rw_slot_t'(9), CST_E);
    drive_inputs();
    push(SRC_FAB_RSP, home_err(f, 1'b1));
    run(SETTLE);
    push(SRC_FAB_RSP, home_wrgo(f));
    run(SETTLE);
    expect_keys(f, '{tidx(ST_A_RD_VR, EV_A_F_ERR), tidx(ST_A_DV_R, EV_A_RESEND),
                     tidx(ST_A_DV_G, EV_A_F_WRGO), tidx(ST_A_DV2, EV_A_RESEND)});
    expect_wrdata(f, 9, 1'b0);
    expect_flow_end(f, 1'b0, 1);

    // The read's ErrRsp and then the WriteBack's, each taken in its turn
    // because the WriteBack is sent only after the read's answer
    f = vic_flow_start("A_RD_VR, both ErrRsp", t + 3, ST_A_RD_VR, 2803, rw_slot_t'(10), CST_E);
    drive_inputs();
    push(SRC_FAB_RSP, home_err(f, 1'b1));
    run(SETTLE);
    push(SRC_FAB_RSP, home_err(f, 1'b0));
    run(SETTLE);
    expect_keys(f, '{tidx(ST_A_RD_VR, EV_A_F_ERR), tidx(ST_A_DV_R, EV_A_RESEND),
                     tidx(ST_A_DV_G, EV_A_F_ERR), tidx(ST_A_DV2, EV_A_RESEND)});
    expect_wrdata(f, -1, 1'b0);
    expect_flow_end(f, 1'b0, 2);

    // A snoop took the victim data before the WriteBack was sent, so the
    // WriteBack is never sent and the ErrRsp ends the tracker at once
    f = vic_flow_start("A_RD_VX", t + 4, ST_A_RD_VX, 2804, no_slot, CST_E);
    drive_inputs();
    push(SRC_FAB_RSP, home_err(f, 1'b1));
    run(SETTLE);
    expect_keys(f, '{tidx(ST_A_RD_VX, EV_A_F_ERR)});
    expect_wrdata(f, -1, 1'b0);
    expect_flow_end(f, 1'b0, 1, 1'b0);
  endtask

  // The same after peer loss: a victim whose answer was lost is written back
  // poisoned (protocol specification, section 7.2)
  task automatic test_vic_err_lost();
    rw_slot_t  no_slot = '1;
    vic_flow_t f;
    int        t = ITRK_BASE + 18;

    load_shipped();
    peer_lost = 1'b1;

    // The read's ErrRsp ahead of the tracker's peer-lost event
    f = vic_flow_start("A_RD_V, ErrRsp before its peer-lost event", t, ST_A_RD_V, 2810,
                       rw_slot_t'(7), CST_E);
    drive_inputs();
    push(SRC_FAB_RSP, home_err(f, 1'b1));
    run(SETTLE);
    itrk_pl_vld = 1'b1;
    itrk_pl_trk = rw_trk_t'(t);
    run(SETTLE);
    push(SRC_FAB_RSP, home_wrgo(f));
    run(SETTLE);
    expect_keys(f, '{tidx(ST_A_RD_V, EV_A_F_ERR), tidx(ST_A_DV, EV_A_PEERLOST),
                     tidx(ST_A_DV_R, EV_A_RESEND), tidx(ST_A_DV_G, EV_A_F_WRGO),
                     tidx(ST_A_DV2, EV_A_RESEND)});
    expect_wrdata(f, int'(no_slot), 1'b1);
    expect_flow_end(f, 1'b0, 1);

    // Victim slot given back by the peer-lost row of A_RD_V
    f = vic_flow_start("A_RD_VR after peer loss", t + 1, ST_A_RD_VR, 2811, no_slot, CST_E);
    drive_inputs();
    push(SRC_FAB_RSP, home_err(f, 1'b1));
    run(SETTLE);
    push(SRC_FAB_RSP, home_wrgo(f));
    run(SETTLE);
    expect_keys(f, '{tidx(ST_A_RD_VR, EV_A_F_ERR), tidx(ST_A_DV_R, EV_A_RESEND),
                     tidx(ST_A_DV_G, EV_A_F_WRGO), tidx(ST_A_DV2, EV_A_RESEND)});
    expect_wrdata(f, int'(no_slot), 1'b1);
    expect_flow_end(f, 1'b0, 1);

    // A snoop of the lost victim took its poison before the WriteBack was sent
    f = vic_flow_start("A_RD_VX after peer loss", t + 2, ST_A_RD_VX, 2812, no_slot, CST_E);
    drive_inputs();
    push(SRC_FAB_RSP, home_err(f, 1'b1));
    run(SETTLE);
    expect_keys(f, '{tidx(ST_A_RD_VX, EV_A_F_ERR)});
    expect_wrdata(f, -1, 1'b0);
    expect_flow_end(f, 1'b0, 1, 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Tests: victim data after a poisoned grant, shipped rows
  // ---------------------------------------------------------------------------

  // The home answers the read with poisoned CompData while the victim is
  // pending. The poison stays with the grant and never reaches the victim's
  // data, from the tracker's WrData or from a snoop of the victim under
  // t_hold (microarchitecture specification, section 4.2).
  task automatic test_vic_psn_grant();
    vic_flow_t f;
    rw_addr_t  y;
    int        t = ITRK_BASE + 24;
    int        m = NO_TRK;

    load_shipped();

    // Dirty victim written back after the WrGo
    f = vic_flow_start("WrData after a poisoned grant", t, ST_A_RD_V, 2820, rw_slot_t'(7), CST_E);
    drive_inputs();
    push(SRC_FAB_DAT, home_data(f, 1'b1));
    run(SETTLE);
    push(SRC_LNK_DAT, peer_answer(f, 1'b1));
    run(SETTLE);
    push(SRC_FAB_RSP, home_wrgo(f));
    run(SETTLE);
    expect_keys(f, '{tidx(ST_A_RD_V, EV_A_F_COMPDATA), tidx(ST_A_DV, EV_A_L_SNPRSPDATA),
                     tidx(ST_A_DV_R, EV_A_RESEND), tidx(ST_A_DV_G, EV_A_F_WRGO),
                     tidx(ST_A_DV2, EV_A_RESEND)});
    expect_wrdata(f, 7, 1'b0);
    for (int i = f.msg0; i < msgs.size(); i++) begin
      if (msgs[i].queue == oq_index(OQ_LNK_DAT) && msgs[i].msg.op == OP_COMP_DATA) m = i;
    end
    if (m == NO_TRK || !msgs[m].msg.poison || msgs[m].msg.cst != CST_E)
      fail({f.what, ": grant"}, "poisoned CompData E", m == NO_TRK ? "none" : $sformatf(
           "state %0d, poison %0b", msgs[m].msg.cst, msgs[m].msg.poison));

    // Dirty victim data taken by a snoop of the victim
    f = vic_flow_start("snoop of the victim after a poisoned grant", t + 1, ST_A_RD_V, 2821,
                       rw_slot_t'(8), CST_E);
    y = line_at(2821, 91);
    drive_inputs();
    push(SRC_FAB_DAT, home_data(f, 1'b1));
    run(SETTLE);
    push(SRC_LNK_DAT, peer_answer(f, 1'b1));
    push(SRC_FAB_SNP, new_evt(EV_A_F_SNPU, y));
    run(SETTLE);
    m = NO_TRK;
    for (int i = f.msg0; i < msgs.size(); i++) begin
      if (msgs[i].queue == oq_index(OQ_FAB_DAT) && msgs[i].msg.op == OP_SNP_RSP_DATA) m = i;
    end
    if (m == NO_TRK || msgs[m].msg.poison || msgs[m].msg.lslot != rw_slot_t'(8))
      fail({f.what, ": SnpRspData"}, "from victim slot 8 without poison", m == NO_TRK ? "none" :
           $sformatf("slot %0d, poison %0b", msgs[m].msg.lslot, msgs[m].msg.poison));
    expect_no_error();
  endtask

  // ---------------------------------------------------------------------------
  // Tests: poisoned victim data from the peer's answer, shipped rows
  // ---------------------------------------------------------------------------

  task automatic test_vic_psn_answer();
    vic_flow_t f;
    rw_evt_t   e;
    rw_addr_t  y;
    int        t = ITRK_BASE + 26;
    int        m = NO_TRK;

    load_shipped();

    // Poisoned answer before the grant, victim written back after its WrGo.
    // The WriteBack goes out after the read's CompData, so the WrGo follows.
    f = vic_flow_start("WrData after a poisoned answer", t, ST_A_RD_V, 2830, rw_slot_t'(9), CST_E);
    drive_inputs();
    e = peer_answer(f, 1'b1);
    e.poison = 1'b1;
    push(SRC_LNK_DAT, e);
    run(SETTLE);
    push(SRC_FAB_DAT, home_data(f, 1'b0));
    run(SETTLE);
    push(SRC_FAB_RSP, home_wrgo(f));
    run(SETTLE);
    expect_wrdata(f, 9, 1'b1);
    for (int i = f.msg0; i < msgs.size(); i++) begin
      if (msgs[i].queue == oq_index(OQ_LNK_DAT) && msgs[i].msg.op == OP_COMP_DATA) m = i;
    end
    if (m == NO_TRK || msgs[m].msg.poison)
      fail({f.what, ": grant"}, "CompData without poison", m == NO_TRK ? "none" :
           $sformatf("poison %0b", msgs[m].msg.poison));

    // Poisoned answer after the grant, victim data taken by a snoop
    f = vic_flow_start("snoop of the victim after a poisoned answer", t + 1, ST_A_RD_V, 2831,
                       rw_slot_t'(10), CST_E);
    y = line_at(2831, 91);
    drive_inputs();
    push(SRC_FAB_DAT, home_data(f, 1'b0));
    run(SETTLE);
    e = peer_answer(f, 1'b1);
    e.poison = 1'b1;
    push(SRC_LNK_DAT, e);
    push(SRC_FAB_SNP, new_evt(EV_A_F_SNPU, y));
    run(SETTLE);
    m = NO_TRK;
    for (int i = f.msg0; i < msgs.size(); i++) begin
      if (msgs[i].queue == oq_index(OQ_FAB_DAT) && msgs[i].msg.op == OP_SNP_RSP_DATA) m = i;
    end
    if (m == NO_TRK || !msgs[m].msg.poison || msgs[m].msg.lslot != rw_slot_t'(10))
      fail({f.what, ": SnpRspData"}, "from victim slot 10 with poison", m == NO_TRK ? "none" :
           $sformatf("slot %0d, poison %0b", msgs[m].msg.lslot, msgs[m].msg.poison));
    expect_no_error();
  endtask

  // ---------------------------------------------------------------------------
  // Tests: grant of a read whose victim a snoop took after its WriteBack
  // ---------------------------------------------------------------------------

  localparam rw_node_t HOME_NODE = 6'd9;
  localparam rw_fid_t  HOME_DBID = 20'h3c3c3;
  localparam rw_fid_t  WRGO_DBID = 20'h2d2d2;

  // Last message on queue q with opcode op since message n, and their count
  function automatic int find_msg(int n, rw_oq_e q, rw_op_e op);
    int m = NO_TRK;
    for (int i = n; i < msgs.size(); i++) begin
      if (msgs[i].queue == oq_index(q) && msgs[i].msg.op == op) m = i;
    end
    return m;
  endfunction

  function automatic int count_msg(int n, rw_oq_e q, rw_op_e op);
    int k = 0;
    for (int i = n; i < msgs.size(); i++) begin
      if (msgs[i].queue == oq_index(q) && msgs[i].msg.op == op) k++;
    end
    return k;
  endfunction

  // A read whose victim answered dirty after the read's own CompData, or
  // after its ErrRsp with read_err, and whose WriteBack is at the home
  // (A_DV_G). The ErrRsp is saved as state I and frees the data slot that
  // the home never filled.
  task automatic vic_to_dv_g(vic_flow_t f, bit read_err);
    int trc0 = trcs.size();
    int out0 = slots_out;
    int i;
    int wb;

    if (read_err) push(SRC_FAB_RSP, home_err(f, 1'b1));
    else push(SRC_FAB_DAT, home_data(f, 1'b0));
    run(SETTLE);
    if (read_err) begin
      i = trc_from(f.trk, trc0);
      if (i == NO_TRK || !trcs[i].rec.slot_free || trcs[i].rec.slot_freed != f.slot ||
          slots_out != out0 - 1)
        fail({f.what, ": data slot at the saved ErrRsp"}, $sformatf("slot %0d freed at commit",
             f.slot), i == NO_TRK ? "no transition" : $sformatf(
             "slot_free %0b of slot %0d, %0d commit frees", trcs[i].rec.slot_free,
             trcs[i].rec.slot_freed, out0 - slots_out));
    end
    push(SRC_LNK_DAT, peer_answer(f, 1'b1));
    run(SETTLE);

    wb = find_msg(f.msg0, OQ_FAB_REQ, OP_WRITE_BACK);
    if (t_state[f.trk] != ST_A_DV_G || wb == NO_TRK ||
        count_msg(f.msg0, OQ_FAB_REQ, OP_WRITE_BACK) != 1)
      fail({f.what, ": WriteBack at the home"}, "one WriteBack, owner in A_DV_G", $sformatf(
           "%0d WriteBacks, state %0d", count_msg(f.msg0, OQ_FAB_REQ, OP_WRITE_BACK),
           t_state[f.trk]));
  endtask

  // The local snoop of the victim in A_DV_G answers the home from the victim
  // slot and grants the read in the same row. The holder's line is written
  // over its pending way in the granted state, and the holder moves to
  // A_GR_X with its line lock. The grant goes to the holder's peer tracker
  // and slot, and its CompAck to the home rides on the CompData as a release
  // record that keeps the tracker. A saved ErrRsp (state I) sends the peer
  // a poisoned ErrRsp instead, without CompAck or release record, and
  // writes the line invalid (protocol specification, sections 4.5 and 9,
  // microarchitecture specification, sections 4.2, 4.3 and 6). Returns the
  // index of the grant's link message.
  task automatic vic_snoop_grant(vic_flow_t f, bit read_err, rw_ecode_e code, output int carrier);
    rw_addr_t  y = line_at(int'(addr_set(f.line)), 91);
    rw_sfway_t w;
    rw_evt_t   e;
    rw_omsg_t  m;
    int        msg0 = msgs.size();
    int        trc0 = trcs.size();
    int        park0 = n_park;
    int        out0 = slots_out;
    int        rsp;
    int        i = NO_TRK;

    carrier = NO_TRK;
    e = new_evt(code, y);
    push(SRC_FAB_SNP, e);
    run(SETTLE);

    // The snoop's own transition, keyed on the way's owner
    for (int k = trc0; k < trcs.size(); k++) begin
      if (trcs[k].rec.holder_vld && int'(trcs[k].rec.holder) == f.trk) i = k;
    end
    if (i == NO_TRK || trcs[i].rec.bad_row ||
        trcs[i].rec.tidx != tidx(ST_A_DV_G, rw_ecode_e'(code + FST_E)))
      fail({f.what, ": snoop row"}, $sformatf("a defined row at %03h with the owner as holder",
           tidx(ST_A_DV_G, rw_ecode_e'(code + FST_E))), i == NO_TRK ? "none" : $sformatf(
           "%03h, bad_row %0b", trcs[i].rec.tidx, trcs[i].rec.bad_row));

    // Answer to the snooping home from the victim slot
    rsp = find_msg(msg0, OQ_FAB_DAT, OP_SNP_RSP_DATA);
    if (rsp == NO_TRK || count_msg(msg0, OQ_FAB_DAT, OP_SNP_RSP_DATA) != 1) begin
      fail({f.what, ": SnpRspData"}, "one on the fabric data queue", $sformatf(
           "%0d", count_msg(msg0, OQ_FAB_DAT, OP_SNP_RSP_DATA)));
    end else begin
      m = msgs[rsp].msg;
      if (m.cst != CST_I || m.tgt != e.node || m.id != e.id || m.lslot != f.vslot ||
          !m.dat_vld || !m.free_after || m.poison)
        fail({f.what, ": SnpRspData"}, $sformatf(
             "state I to node %0d ID %05h, from victim slot %0d freed after the read, no poison",
             e.node, e.id, f.vslot), $sformatf(
             "state %0d to node %0d ID %05h, slot %0d, dat_vld %0b, free_after %0b, poison %0b",
             m.cst, m.tgt, m.id, m.lslot, m.dat_vld, m.free_after, m.poison));
    end

    // Grant to the holder's peer, or its poisoned ErrRsp
    if (!read_err) begin
      carrier = find_msg(msg0, OQ_LNK_DAT, OP_COMP_DATA);
      if (carrier == NO_TRK || count_msg(msg0, OQ_LNK_DAT, OP_COMP_DATA) != 1) begin
        fail({f.what, ": grant"}, "one link CompData", $sformatf(
             "%0d", count_msg(msg0, OQ_LNK_DAT, OP_COMP_DATA)));
      end else begin
        m = msgs[carrier].msg;
        if (m.addr != f.line || m.dst_trk != PEER_TRK || m.rslot != PEER_SLOT ||
            m.src_trk != LTRK_W'(f.trk) || m.cst != CST_E || m.poison || m.lslot != f.slot ||
            !m.dat_vld || !m.free_after)
          fail({f.what, ": grant"}, $sformatf(
               "line %0h state E to %0d slot %0d from %0d, slot %0d freed after the read",
               f.line, PEER_TRK, PEER_SLOT, f.trk, f.slot), $sformatf(
               "line %0h state %0d to %0d slot %0d from %0d, slot %0d, free_after %0b, poison %0b",
               m.addr, m.cst, m.dst_trk, m.rslot, m.src_trk, m.lslot, m.free_after, m.poison));
        if (!m.rel_vld || !m.rel_keep || !m.park_vld || m.park_node != HOME_NODE ||
            m.park_id != HOME_DBID)
          fail({f.what, ": release record"}, $sformatf(
               "keep set, CompAck to node %0d DBID %05h", HOME_NODE, HOME_DBID), $sformatf(
               "rel_vld %0b keep %0b, park_vld %0b to node %0d DBID %05h", m.rel_vld,
               m.rel_keep, m.park_vld, m.park_node, m.park_id));
      end
    end else begin
      rsp = find_msg(msg0, OQ_LNK_RSP, OP_ERR_RSP);
      if (count_msg(msg0, OQ_LNK_DAT, OP_COMP_DATA) != 0 || rsp == NO_TRK ||
          count_msg(msg0, OQ_LNK_RSP, OP_ERR_RSP) != 1) begin
        fail({f.what, ": completion to the peer"}, "one ErrRsp, no CompData", $sformatf(
             "%0d ErrRsp, %0d CompData", count_msg(msg0, OQ_LNK_RSP, OP_ERR_RSP),
             count_msg(msg0, OQ_LNK_DAT, OP_COMP_DATA)));
      end else begin
        m = msgs[rsp].msg;
        if (m.addr != f.line || m.dst_trk != PEER_TRK || !m.poison || m.cst != CST_I ||
            m.dat_vld)
          fail({f.what, ": ErrRsp to the peer"}, $sformatf(
               "line %0h state I poisoned to peer tracker %0d, no data", f.line, PEER_TRK),
               $sformatf("line %0h state %0d poison %0b to %0d, dat_vld %0b", m.addr, m.cst,
                         m.poison, m.dst_trk, m.dat_vld));
      end
      foreach (msgs[k]) begin
        if (k >= msg0 && msgs[k].msg.rel_vld)
          fail({f.what, ": release record"}, "none", $sformatf("on queue %0d",
               msgs[k].queue));
      end
    end
    if (count_msg(msg0, OQ_FAB_RSP, OP_COMP_ACK) != 0 || count_msg(msg0, OQ_FAB_REQ, OP_RD_SHARED) +
        count_msg(msg0, OQ_FAB_REQ, OP_RD_UNIQUE) + count_msg(msg0, OQ_FAB_REQ, OP_WRITE_BACK) != 0)
      fail({f.what, ": other messages"}, "no CompAck sent at once, no request", $sformatf(
           "%0d CompAck", count_msg(msg0, OQ_FAB_RSP, OP_COMP_ACK)));
    if (n_park != park0)
      fail({f.what, ": CompAck before the release"}, "none", $sformatf("%0d", n_park - park0));
    if (slots_out != out0)
      fail({f.what, ": commit frees"}, "none, the reads free both slots", $sformatf(
           "%0d", out0 - slots_out));

    // Holder's way
    w = sf_set[addr_set(f.line)][1];
    if (w.tag != addr_tag(f.line) || w.st != (read_err ? FST_I : FST_E) || w.pend || w.pin)
      fail({f.what, ": holder's way"}, $sformatf("line %0h %s, not pending, unpinned", f.line,
           read_err ? "I" : "E"), $sformatf("tag %0h state %0d pend %0b pin %0b", w.tag, w.st,
           w.pend, w.pin));

    // Holder and snoop entry
    if (!t_vld[f.trk] || t_state[f.trk] != ST_A_GR_X || t_frel[f.trk] != FREL_NONE ||
        !c_act[f.trk] || !c_hold[f.trk] || c_line[f.trk] != f.line)
      fail({f.what, ": holder"}, "valid in A_GR_X, not armed, holding its line lock", $sformatf(
           "valid %0b state %0d frel %0d, lock %0b", t_vld[f.trk], t_state[f.trk], t_frel[f.trk],
           c_act[f.trk] && c_hold[f.trk]));
    if (t_ent[f.trk].vslot != NO_SLOT_TB || (!read_err && t_ent[f.trk].slot != NO_SLOT_TB))
      fail({f.what, ": holder's slots"}, read_err ? "no victim slot" : "no data or victim slot",
           $sformatf("slot %0d, victim slot %0d", t_ent[f.trk].slot, t_ent[f.trk].vslot));
    for (int t = SNP_OUT_BASE; t < SNP_OUT_BASE + N_SNP_OUT; t++) begin
      if (t_vld[t]) fail({f.what, ": snoop-to-peer entry"}, "none kept", $sformatf("%0d", t));
    end
  endtask

  // The link transmitter's release record of a keep grant sends exactly the
  // parked CompAck to the home. It releases no tracker and frees no slot,
  // and the trackers that exist stay as they are.
  task automatic vic_keep_release(vic_flow_t f, int carrier, int keep_trk[$]);
    rw_rel_t   r;
    int        park0 = n_park;
    int        pop0 = n_lrel_pop;
    int        frel0 = frels.size();
    int        cfl0 = n_cfl_frel;
    int        trc0 = trcs.size();
    int        out0 = slots_out;
    rw_state_t st[$];

    foreach (keep_trk[k]) st.push_back(t_state[keep_trk[k]]);
    r           = '0;
    r.trk       = msgs[carrier].msg.rel_trk;
    r.keep      = msgs[carrier].msg.rel_keep;
    r.park_vld  = msgs[carrier].msg.park_vld;
    r.park_node = msgs[carrier].msg.park_node;
    r.park_id   = msgs[carrier].msg.park_id;
    rel_q.push_back(r);
    run(SETTLE);

    if (n_lrel_pop != pop0 + 1)
      fail({f.what, ": release taken"}, "1", $sformatf("%0d", n_lrel_pop - pop0));
    if (n_park != park0 + 1 || last_park_node != HOME_NODE || last_park_id != HOME_DBID)
      fail({f.what, ": CompAck to the home"}, $sformatf("one, to node %0d DBID %05h", HOME_NODE,
           HOME_DBID), $sformatf("%0d, last to node %0d DBID %05h", n_park - park0,
           last_park_node, last_park_id));
    if (frels.size() != frel0 || n_cfl_frel != cfl0)
      fail({f.what, ": tracker release"}, "none", $sformatf(
           "%0d tracker, %0d line releases, first of tracker %0d", frels.size() - frel0,
           n_cfl_frel - cfl0, frels.size() > frel0 ? frels[frel0].trk : -1));
    if (trcs.size() != trc0)
      fail({f.what, ": transitions"}, "none", $sformatf("%0d, first of tracker %0d",
           trcs.size() - trc0, trcs[trc0].rec.trk));
    if (slots_out != out0)
      fail({f.what, ": slot frees"}, "none", $sformatf("%0d", out0 - slots_out));
    foreach (keep_trk[k]) begin
      int t = keep_trk[k];
      if (!t_vld[t] || t_state[t] != st[k] || !c_act[t] || !c_hold[t])
        fail({f.what, $sformatf(": tracker %0d after the release", t)}, $sformatf(
             "valid in state %0d, holding its line lock", st[k]), $sformatf(
             "valid %0b state %0d, lock %0b", t_vld[t], t_state[t], c_act[t] && c_hold[t]));
    end
  endtask

  // The stale WriteBack's WrGo is answered with WrData in state I, which
  // reads no slot, and frees the tracker and its line lock. Requests that
  // the free wakes may send others.
  task automatic vic_stale_wrgo(vic_flow_t f, int others = 0);
    rw_evt_t  e = home_wrgo(f);
    rw_omsg_t m;
    int       msg0 = msgs.size();
    int       trc0 = trcs.size();
    int       out0 = slots_out;
    int       d;
    int       i;

    e.aux_id = WRGO_DBID;
    push(SRC_FAB_RSP, e);
    run(SETTLE);

    d = find_msg(msg0, OQ_FAB_DAT, OP_WR_DATA);
    if (d == NO_TRK || count_msg(msg0, OQ_FAB_DAT, OP_WR_DATA) != 1 ||
        msgs.size() > msg0 + 1 + others) begin
      fail({f.what, ": WrData"}, $sformatf("one WrData, %0d messages at most", 1 + others),
           $sformatf("%0d WrData, %0d messages", count_msg(msg0, OQ_FAB_DAT, OP_WR_DATA),
                     msgs.size() - msg0));
    end else begin
      m = msgs[d].msg;
      if (m.cst != CST_I || m.poison || m.lslot != NO_SLOT_TB || m.free_after || m.tgt != HOME_NODE
          || m.id != WRGO_DBID)
        fail({f.what, ": WrData"}, $sformatf(
             "state I to node %0d ID %05h, no slot read, no poison", HOME_NODE, WRGO_DBID),
             $sformatf("state %0d to node %0d ID %05h, slot %0d, free_after %0b, poison %0b",
                       m.cst, m.tgt, m.id, m.lslot, m.free_after, m.poison));
    end
    i = trc_from(f.trk, trc0);
    if (i == NO_TRK || trcs[i].rec.bad_row || trcs[i].rec.tidx != tidx(ST_A_GR_X, EV_A_F_WRGO) ||
        !trcs[i].rec.trk_free || trcs[i].rec.slot_free || trcs[i].rec.vslot_free)
      fail({f.what, ": WrGo row"}, $sformatf("a defined row at %03h that frees the tracker only",
           tidx(ST_A_GR_X, EV_A_F_WRGO)), i == NO_TRK ? "none" : $sformatf(
           "%03h, bad_row %0b, trk_free %0b, slot_free %0b, vslot_free %0b", trcs[i].rec.tidx,
           trcs[i].rec.bad_row, trcs[i].rec.trk_free, trcs[i].rec.slot_free,
           trcs[i].rec.vslot_free));
    if (t_vld[f.trk] || c_act[f.trk])
      fail({f.what, ": end"}, "tracker and line lock free", $sformatf("tracker %0b, lock %0b",
           t_vld[f.trk], c_act[f.trk]));
    if (slots_out != out0)
      fail({f.what, ": slot frees at the WrGo"}, "none", $sformatf("%0d", out0 - slots_out));
  endtask

  function automatic vic_flow_t grant_flow_start(string what, int t, int set, rw_slot_t vs);
    vic_flow_t f = vic_flow_start(what, t, ST_A_RD_V, set, vs, CST_I);
    t_ent[t].peer_slot = PEER_SLOT;
    return f;
  endfunction

  // Victim snoop after the read's CompData and the victim's WriteBack: the
  // grant, its CompAck on the returned release, then the stale WrGo
  task automatic test_vic_snoop_grant();
    vic_flow_t f;
    int        c;

    load_shipped();
    f = grant_flow_start("victim snoop in A_DV_G", ITRK_BASE + 3, 2900, rw_slot_t'(7));
    drive_inputs();
    vic_to_dv_g(f, 1'b0);
    vic_snoop_grant(f, 1'b0, EV_A_F_SNPS, c);
    if (c != NO_TRK) vic_keep_release(f, c, '{f.trk});
    vic_stale_wrgo(f);
    expect_keys(f, '{tidx(ST_A_RD_V, EV_A_F_COMPDATA), tidx(ST_A_DV, EV_A_L_SNPRSPDATA),
                     tidx(ST_A_DV_R, EV_A_RESEND), tidx(ST_A_GR_X, EV_A_F_WRGO)});
    if (count_msg(f.msg0, OQ_FAB_RSP, OP_COMP_ACK) != 0 || n_park != f.park0 + 1)
      fail({f.what, ": CompAcks of the flow"}, "one, on the release", $sformatf(
           "%0d sent, %0d on releases", count_msg(f.msg0, OQ_FAB_RSP, OP_COMP_ACK),
           n_park - f.park0));
    expect_no_error();
  endtask

  // The same after the home's ErrRsp to the read
  task automatic test_vic_snoop_grant_err();
    vic_flow_t f;
    int        c;

    load_shipped();
    f = grant_flow_start("victim snoop in A_DV_G after the read's ErrRsp", ITRK_BASE + 4, 2901,
                         rw_slot_t'(8));
    drive_inputs();
    vic_to_dv_g(f, 1'b1);
    vic_snoop_grant(f, 1'b1, EV_A_F_SNPU, c);
    vic_stale_wrgo(f);
    expect_keys(f, '{tidx(ST_A_RD_V, EV_A_F_ERR), tidx(ST_A_DV, EV_A_L_SNPRSPDATA),
                     tidx(ST_A_DV_R, EV_A_RESEND), tidx(ST_A_GR_X, EV_A_F_WRGO)});
    if (count_msg(f.msg0, OQ_FAB_RSP, OP_COMP_ACK) != 0 || n_park != f.park0)
      fail({f.what, ": CompAcks of the flow"}, "none", $sformatf("%0d sent, %0d parked",
           count_msg(f.msg0, OQ_FAB_RSP, OP_COMP_ACK), n_park - f.park0));
    if (n_err != 1 || last_err_code != 4'd4)
      fail({f.what, ": error reports"}, "one, ERR_FABRIC (4)", $sformatf("%0d, code %0d", n_err,
           last_err_code));
  endtask

  // The stale WrGo may come before the link has sent the grant, so the
  // release record arrives after the holder is freed. The holder's tracker
  // and the snoop's are then given to new events, which the record must
  // leave alone while its CompAck still goes out.
  task automatic test_vic_keep_realloc();
    vic_flow_t f;
    rw_addr_t  z = line_at(2911, 5);
    rw_addr_t  v = line_at(2912, 5);
    rw_evt_t   e;
    int        c;
    int        s = NO_TRK;
    int        n;

    load_shipped();
    f = grant_flow_start("keep release after reallocation", free_trk(KIND_ITRK), 2910,
                         rw_slot_t'(9));
    drive_inputs();
    vic_to_dv_g(f, 1'b0);
    n = trcs.size();
    vic_snoop_grant(f, 1'b0, EV_A_F_SNPS, c);
    for (int k = n; k < trcs.size(); k++) begin
      if (trcs[k].rec.holder_vld && int'(trcs[k].rec.holder) == f.trk) s = int'(trcs[k].rec.trk);
    end
    vic_stale_wrgo(f);
    if (c == NO_TRK || s == NO_TRK) return;

    // A link read takes the holder's tracker, and a forwarded snoop the
    // snoop's entry
    e           = new_evt(EV_A_L_RDS, z);
    e.peer_trk  = LTRK_W'(7);
    e.peer_slot = LSLOT_W'(9);
    push(SRC_LNK_REQ, e);
    sf_touch(addr_set(v));
    sf_set[addr_set(v)][0] = sf_line(v, FST_E);
    drive_inputs();
    push(SRC_FAB_SNP, new_evt(EV_A_F_SNPS, v));
    run(SETTLE);
    if (!t_vld[f.trk] || t_state[f.trk] != 4'd1 || c_line[f.trk] != z || !t_vld[s] ||
        t_state[s] != 4'd14 || c_line[s] != v)
      fail({f.what, ": trackers given again"}, $sformatf(
           "%0d reading line %0h in A_RD, %0d snooping line %0h in SO_SNP", f.trk, z, s, v),
           $sformatf("%0d valid %0b state %0d, %0d valid %0b state %0d", f.trk, t_vld[f.trk],
                     t_state[f.trk], s, t_vld[s], t_state[s]));

    vic_keep_release(f, c, '{f.trk, s});
    expect_no_error();
  endtask

  // A link read of the victim line that parked on the owner keeps the
  // victim line's lock through the grant, which wakes nothing, and is woken
  // when the stale WrGo frees the owner. No request of the victim line goes
  // to the home before the stale WriteBack has had its WrGo (protocol
  // specification, sections 4.5 and 6).
  task automatic test_vic_grant_parked();
    vic_flow_t f;
    rw_addr_t  y;
    rw_evt_t   e;
    int        p;
    int        c;
    int        wd;
    int        rd;
    int        n;

    load_shipped();
    f = grant_flow_start("read of the victim line parked on the owner", ITRK_BASE + 6, 2930,
                         rw_slot_t'(11));
    y = line_at(2930, 91);
    drive_inputs();
    vic_to_dv_g(f, 1'b0);

    p           = free_trk(KIND_ITRK);
    e           = new_evt(EV_A_L_RDS, y);
    e.peer_trk  = LTRK_W'(7);
    e.peer_slot = LSLOT_W'(9);
    push(SRC_LNK_REQ, e);
    run(SETTLE);
    if (!t_vld[p] || c_on[p] != f.trk || !c_act[p] || !c_hold[p] || c_line[p] != y)
      fail({f.what, ": park"}, $sformatf("tracker %0d parked on %0d, holding line %0h", p, f.trk,
           y), $sformatf("valid %0b on %0d, lock %0b", t_vld[p], c_on[p], c_act[p] && c_hold[p]));

    vic_snoop_grant(f, 1'b0, EV_A_F_SNPS, c);
    if (!t_vld[p] || c_on[p] != f.trk || t_state[p] != ST_IDLE)
      fail({f.what, ": request after the grant"}, $sformatf("still parked on %0d", f.trk),
           $sformatf("valid %0b on %0d, state %0d", t_vld[p], c_on[p], t_state[p]));
    if (c != NO_TRK) vic_keep_release(f, c, '{f.trk, p});

    n = msgs.size();
    vic_stale_wrgo(f, 1);
    run(SETTLE);
    wd = find_msg(n, OQ_FAB_DAT, OP_WR_DATA);
    rd = find_msg(n, OQ_FAB_REQ, OP_RD_SHARED);
    if (rd == NO_TRK || msgs[rd].msg.addr != y || wd == NO_TRK || msgs[rd].cycle <= msgs[wd].cycle
        || !t_vld[p] || t_state[p] != 4'd1 || c_on[p] != NO_TRK)
      fail({f.what, ": woken request"}, "RdShared of the victim line after the WrData, in A_RD",
           $sformatf("RdShared %0b at cycle %0d, WrData at cycle %0d, state %0d, parked on %0d",
           rd != NO_TRK, rd == NO_TRK ? -1 : msgs[rd].cycle, wd == NO_TRK ? -1 : msgs[wd].cycle,
           t_state[p], c_on[p]));
    expect_no_error();
  endtask

  // The victim's WriteBack goes to the home only after the read's own answer,
  // CompData or ErrRsp, whether the victim answered dirty or was lost with
  // the peer, and never once a snoop has taken the victim's data (protocol
  // specification, section 4.5)
  task automatic vic_wb_after(vic_flow_t f, bit read_err, bit lost);
    rw_evt_t e;
    int      trc0;
    int      wb;
    int      i;

    if (lost) begin
      offer_peer_lost(f.trk);
    end else begin
      push(SRC_LNK_DAT, peer_answer(f, 1'b1));
      run(2 * SETTLE);
    end
    if (t_state[f.trk] != ST_A_RD_VR || count_msg(f.msg0, OQ_FAB_REQ, OP_WRITE_BACK) != 0)
      fail({f.what, ": before the read's answer"}, "A_RD_VR, no WriteBack", $sformatf(
           "state %0d, %0d WriteBacks", t_state[f.trk],
           count_msg(f.msg0, OQ_FAB_REQ, OP_WRITE_BACK)));

    trc0 = trcs.size();
    if (read_err) push(SRC_FAB_RSP, home_err(f, 1'b1));
    else push(SRC_FAB_DAT, home_data(f, 1'b0));
    run(SETTLE);
    i  = trc_from(f.trk, trc0);
    wb = find_msg(f.msg0, OQ_FAB_REQ, OP_WRITE_BACK);
    if (wb == NO_TRK || count_msg(f.msg0, OQ_FAB_REQ, OP_WRITE_BACK) != 1 || i == NO_TRK ||
        msgs[wb].cycle <= trcs[i].cycle)
      fail({f.what, ": WriteBack"}, "one, after the commit of the read's answer", wb == NO_TRK ?
           "none" : $sformatf("%0d, at cycle %0d, answer at cycle %0d",
           count_msg(f.msg0, OQ_FAB_REQ, OP_WRITE_BACK), msgs[wb].cycle,
           i == NO_TRK ? -1 : trcs[i].cycle));
    else if (msgs[wb].msg.addr != line_at(int'(addr_set(f.line)), 91))
      fail({f.what, ": WriteBack line"}, "the victim's", $sformatf("%0h", msgs[wb].msg.addr));
    if (wb == NO_TRK) return;

    e    = home_wrgo(f);
    e.id = msgs[wb].msg.id;
    push(SRC_FAB_RSP, e);
    run(SETTLE);
    expect_keys(f, '{tidx(ST_A_RD_V, lost ? EV_A_PEERLOST : EV_A_L_SNPRSPDATA),
                     tidx(ST_A_RD_VR, read_err ? EV_A_F_ERR : EV_A_F_COMPDATA),
                     tidx(ST_A_DV_R, EV_A_RESEND), tidx(ST_A_DV_G, EV_A_F_WRGO),
                     tidx(ST_A_DV2, EV_A_RESEND)});
    expect_wrdata(f, lost ? int'(NO_SLOT_TB) : int'(f.vslot), lost);
    expect_flow_end(f, !read_err, read_err ? 1 : 0);
  endtask

  task automatic test_vic_wb_order();
    vic_flow_t f;
    int        t = ITRK_BASE + 5;

    load_shipped();

    f = vic_flow_start("dirty answer, then CompData", t, ST_A_RD_V, 2920, rw_slot_t'(7), CST_I);
    drive_inputs();
    vic_wb_after(f, 1'b0, 1'b0);

    f = vic_flow_start("dirty answer, then ErrRsp", t + 1, ST_A_RD_V, 2921, rw_slot_t'(8), CST_I);
    drive_inputs();
    vic_wb_after(f, 1'b1, 1'b0);

    // A snoop takes the data while the WriteBack waits, so none is sent
    f = vic_flow_start("snoop before the read's answer", t + 2, ST_A_RD_V, 2922, rw_slot_t'(9),
                       CST_I);
    drive_inputs();
    push(SRC_LNK_DAT, peer_answer(f, 1'b1));
    run(SETTLE);
    push(SRC_FAB_SNP, new_evt(EV_A_F_SNPS, line_at(2922, 91)));
    run(SETTLE);
    if (t_state[f.trk] != ST_A_RD_VX || find_msg(f.msg0, OQ_FAB_DAT, OP_SNP_RSP_DATA) == NO_TRK)
      fail({f.what, ": snoop"}, "answered from the victim slot, owner in A_RD_VX", $sformatf(
           "state %0d", t_state[f.trk]));
    push(SRC_FAB_DAT, home_data(f, 1'b0));
    run(SETTLE);
    expect_keys(f, '{tidx(ST_A_RD_V, EV_A_L_SNPRSPDATA), tidx(ST_A_RD_VX, EV_A_F_COMPDATA)});
    if (count_msg(f.msg0, OQ_FAB_REQ, OP_WRITE_BACK) != 0)
      fail({f.what, ": WriteBack"}, "none", $sformatf("%0d",
           count_msg(f.msg0, OQ_FAB_REQ, OP_WRITE_BACK)));
    expect_wrdata(f, -1, 1'b0);
    expect_flow_end(f, 1'b1, 0);

    // The victim lost with the peer, written back poisoned after the read's
    // answer
    peer_lost = 1'b1;
    f = vic_flow_start("victim lost, then CompData", t + 3, ST_A_RD_V, 2923, rw_slot_t'(10),
                       CST_I);
    drive_inputs();
    vic_wb_after(f, 1'b0, 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Tests: requests of a way pinned by a snoop outside the line lock, shipped
  // rows
  // ---------------------------------------------------------------------------

  localparam rw_state_t ST_A_RD    = 4'd1;
  localparam rw_state_t ST_SO_SNP  = 4'd14;
  localparam int        N_PEER_REQ = 7;

  // Peer request codes, held and not held
  function automatic rw_ecode_e peer_code(int i);
    case (i)
      0:       return EV_A_L_RDS;
      1:       return EV_A_L_RDU;
      2:       return EV_A_L_CLU;
      3:       return EV_A_L_WB;
      4:       return EV_A_L_EVICT;
      5:       return EV_A_L_RDS_NH;
      default: return EV_A_L_RDU_NH;
    endcase
  endfunction

  function automatic string peer_name(rw_ecode_e code);
    case (code)
      EV_A_L_RDS:    return "RdShared";
      EV_A_L_RDU:    return "RdUnique";
      EV_A_L_CLU:    return "CleanUnique";
      EV_A_L_WB:     return "WriteBack";
      EV_A_L_EVICT:  return "Evict";
      EV_A_L_RDS_NH: return "RdShared not held";
      default:       return "RdUnique not held";
    endcase
  endfunction

  function automatic string fst_name(rw_fst_e st);
    case (st)
      FST_S:   return "S";
      FST_O:   return "O";
      FST_E:   return "E";
      default: return "I";
    endcase
  endfunction

  // The not-held codes carry no filter state in their key
  function automatic rw_tidx_t peer_key(rw_state_t st, rw_ecode_e code, rw_fst_e fst);
    if (code == EV_A_L_RDS_NH || code == EV_A_L_RDU_NH) return tidx(st, code);
    return tidx(st, rw_ecode_e'(code + fst));
  endfunction

  function automatic rw_evt_t peer_req(rw_ecode_e code, rw_addr_t x);
    rw_evt_t e = new_evt(code, x);
    e.peer_trk  = PEER_TRK;
    e.peer_slot = PEER_SLOT;
    return e;
  endfunction

  // Conflict unit command of the commit of trace record i
  function automatic int cfl_of(int i);
    foreach (cfls[k]) begin
      if (cfls[k].cycle == trcs[i].cycle && cfls[k].trk == int'(trcs[i].rec.trk)) return k;
    end
    return NO_TRK;
  endfunction

  // Messages of line x to the home's request channel or to the peer since
  // message n
  function automatic int line_msgs(int n, rw_addr_t x);
    int k = 0;
    for (int i = n; i < msgs.size(); i++) begin
      if (msgs[i].msg.addr == x && (msgs[i].queue == oq_index(OQ_FAB_REQ) ||
                                    msgs[i].queue == oq_index(OQ_LNK_RSP) ||
                                    msgs[i].queue == oq_index(OQ_LNK_DAT)))
        k++;
    end
    return k;
  endfunction

  // Snoop-to-peer entry s forwarded for line x without its line lock, and
  // the way of x pinned for its answer with the line in state st
  function automatic void pin_snoop(int s, rw_addr_t x, int way, rw_fst_e st);
    rw_sfway_t w = none_way;

    preset_trk(s, ST_SO_SNP, x, 1'b0);
    t_ent[s].code = EV_A_F_SNPU;
    t_ent[s].way  = rw_way_t'(way);
    w.tag         = addr_tag(x);
    w.st          = st;
    w.pin         = 1'b1;
    sf_touch(addr_set(x));
    sf_set[addr_set(x)][way] = w;
  endfunction

  // Tracker r holds the request's event as it arrived
  task automatic expect_saved(string what, int r, rw_evt_t e);
    rw_trk_ent_t t = t_ent[r];
    if (t.code != e.code || t.addr != e.addr || t.req_node != e.node || t.req_id != e.id ||
        t.peer_trk != e.peer_trk || t.peer_slot != e.peer_slot)
      fail({what, ": saved event"}, $sformatf(
           "code %0d line %0h from node %0d ID %05h, peer tracker %0d slot %0d", e.code, e.addr,
           e.node, e.id, e.peer_trk, e.peer_slot), $sformatf(
           "code %0d line %0h from node %0d ID %05h, peer tracker %0d slot %0d", t.code, t.addr,
           t.req_node, t.req_id, t.peer_trk, t.peer_slot));
  endtask

  // A request put back keeps its tracker in state 0 and holds its line lock
  task automatic expect_kept(string what, int r, rw_evt_t e);
    if (!t_vld[r] || t_state[r] != ST_IDLE || !c_act[r] || !c_hold[r] || c_line[r] != e.addr)
      fail({what, ": request"}, "valid in state 0, holding the line lock", $sformatf(
           "valid %0b state %0d, lock %0b", t_vld[r], t_state[r], c_act[r] && c_hold[r] &&
           c_line[r] == e.addr));
    expect_saved(what, r, e);
  endtask

  // Every transition of tracker r among trace records from to to-1 put it
  // back: no row, no filter write, no free, a resend marked and neither a
  // wait nor a park. Returns their number.
  function automatic int put_backs(string what, int r, int from, int to);
    int n = 0;
    for (int i = from; i < to; i++) begin
      int k;
      if (int'(trcs[i].rec.trk) != r) continue;
      k = cfl_of(i);
      if (trcs[i].rec.tent != '0 || trcs[i].rec.bad_row || trcs[i].rec.sf_wr ||
          trcs[i].rec.trk_free || k == NO_TRK || !cfls[k].resend || cfls[k].waits || cfls[k].park)
        fail({what, $sformatf(": transition %0d of tracker %0d", n, r)},
             "put back as a resend without a row", $sformatf(
             "key %03h row %0b bad_row %0b sf_wr %0b trk_free %0b, %s", trcs[i].rec.tidx,
             trcs[i].rec.tent != '0, trcs[i].rec.bad_row, trcs[i].rec.sf_wr,
             trcs[i].rec.trk_free, k == NO_TRK ? "no conflict unit command" : $sformatf(
             "resend %0b wait %0b park %0b", cfls[k].resend, cfls[k].waits, cfls[k].park)));
      n++;
    end
    return n;
  endfunction

  // The peer's answer to snoop entry s writes way of line x in state st,
  // unpinned, and frees the entry. Returns the index of its trace record.
  task automatic pin_answer(string what, int s, rw_addr_t x, int way, rw_cst_e cst, rw_fst_e st,
                            output int at);
    rw_evt_t   e = trk_evt(EV_A_L_SNPRSP, s);
    rw_sfway_t w;
    int        trc0 = trcs.size();

    e.cst = cst;
    push(SRC_LNK_RSP, e);
    run(2 * SETTLE);
    at = trc_from(s, trc0);
    if (at == NO_TRK) begin
      fail({what, ": snoop's answer"}, $sformatf("a row at %03h", tidx(ST_SO_SNP, EV_A_L_SNPRSP)),
           "none");
      return;
    end
    w = trcs[at].rec.sf_new;
    if (trcs[at].rec.tidx != tidx(ST_SO_SNP, EV_A_L_SNPRSP) || trcs[at].rec.bad_row ||
        !trcs[at].rec.trk_free || !trcs[at].rec.sf_wr || int'(trcs[at].rec.sf_way) != way ||
        w.tag != addr_tag(x) || w.st != st || w.pin || w.pend)
      fail({what, ": snoop's answer"}, $sformatf(
           "row at %03h freeing the entry, way %0d written %s unpinned", tidx(
           ST_SO_SNP, EV_A_L_SNPRSP), way, fst_name(st)), $sformatf(
           "%03h bad_row %0b trk_free %0b, sf_wr %0b way %0d tag %0h state %0d pin %0b pend %0b",
           trcs[at].rec.tidx, trcs[at].rec.bad_row, trcs[at].rec.trk_free, trcs[at].rec.sf_wr,
           trcs[at].rec.sf_way, w.tag, w.st, w.pin, w.pend));
  endtask

  // After the answer the request replays exactly once more and runs the
  // defined row at key
  task automatic expect_row_after(string what, int r, int at, rw_tidx_t key);
    int i = trc_from(r, at + 1);
    int n = 0;

    for (int k = at + 1; k < trcs.size(); k++) if (int'(trcs[k].rec.trk) == r) n++;
    if (i == NO_TRK || n != 1 || trcs[i].rec.tidx != key || trcs[i].rec.tent == '0 ||
        trcs[i].rec.bad_row)
      fail({what, ": replay after the answer"}, $sformatf("one transition, the row at %03h", key),
           i == NO_TRK ? "none" : $sformatf("%0d, first %03h row %0b bad_row %0b", n,
           trcs[i].rec.tidx, trcs[i].rec.tent != '0, trcs[i].rec.bad_row));
  endtask

  // New request r of a line held by h went to the table, whose row at key
  // made it wait: r is in h's retry queue in state 0 with its event saved,
  // without the line lock and without a resend
  task automatic expect_wait(string what, int r, int h, int trc0, rw_evt_t e, rw_tidx_t key);
    int i = trc_from(r, trc0);
    int k;
    bit queued = 1'b0;

    if (i == NO_TRK) begin
      fail({what, ": request with a holder"}, $sformatf("the row at %03h", key), "no transition");
      return;
    end
    k = cfl_of(i);
    if (trcs[i].rec.tidx != key || trcs[i].rec.bad_row || !trcs[i].rec.tent.t_wait ||
        !trcs[i].rec.holder_vld || int'(trcs[i].rec.holder) != h)
      fail({what, ": request with a holder"}, $sformatf("the wait row at %03h, holder %0d", key, h),
           $sformatf("%03h t_wait %0b bad_row %0b, holder %0b/%0d", trcs[i].rec.tidx,
           trcs[i].rec.tent.t_wait, trcs[i].rec.bad_row, trcs[i].rec.holder_vld,
           trcs[i].rec.holder));
    if (k == NO_TRK || !cfls[k].waits || cfls[k].on != h || cfls[k].resend || cfls[k].park)
      fail({what, ": conflict unit"}, $sformatf("wait on %0d, no resend", h),
           k == NO_TRK ? "no command" : $sformatf("wait %0b on %0d, resend %0b, park %0b",
           cfls[k].waits, cfls[k].on, cfls[k].resend, cfls[k].park));
    foreach (c_queue[h][q]) if (c_queue[h][q] == r) queued = 1'b1;
    if (!queued || !t_vld[r] || t_state[r] != ST_IDLE || c_hold[r])
      fail({what, ": waiter"}, $sformatf("in the retry queue of %0d, state 0, no lock", h),
           $sformatf("queued %0b valid %0b state %0d lock %0b", queued, t_vld[r], t_state[r],
           c_hold[r]));
    if (trc_from(r, i + 1) != NO_TRK)
      fail({what, ": transitions while waiting"}, "none", $sformatf(
           "key %03h", trcs[trc_from(r, i + 1)].rec.tidx));
    expect_saved(what, r, e);
  endtask

  // A new peer request of a line without a holder, whose way a snoop-to-peer
  // entry has pinned outside the line lock, is put back as a resend for
  // every code and line state. Its tracker stays in state 0 with the event
  // saved and takes the line lock, and each resend is put back until the
  // snoop's answer writes the way. The request then runs the row of the
  // state that the answer left (microarchitecture specification, section
  // 3.4, protocol specification, rule R4).
  task automatic test_pin_busy_new();
    rw_fst_e pin_st [3] = '{FST_E, FST_O, FST_S};
    rw_cst_e ans_cst[3] = '{CST_I, CST_S, CST_I};
    rw_fst_e ans_st [3] = '{FST_I, FST_S, FST_I};
    int      way = 4;

    load_shipped();
    for (int v = 0; v < 3; v++) begin
      for (int c = 0; c < N_PEER_REQ; c++) begin
        rw_ecode_e code = peer_code(c);
        rw_addr_t  x = line_at(100 + 8 * v + c, 3);
        string     what;
        rw_evt_t   e;
        int        s;
        int        r;
        int        trc0;
        int        msg0;
        int        i;
        int        k;
        int        n;
        int        at;

        what = $sformatf("new %s, way pinned in %s, answered %s", peer_name(code),
                         fst_name(pin_st[v]), fst_name(ans_st[v]));
        s    = free_trk(KIND_SNP_OUT);
        pin_snoop(s, x, way, pin_st[v]);
        drive_inputs();

        r    = free_trk(KIND_ITRK);
        trc0 = trcs.size();
        msg0 = msgs.size();
        e    = peer_req(code, x);
        push(SRC_LNK_REQ, e);
        run(4 * SETTLE);

        // Put back while the way is pinned
        i = trc_from(r, trc0);
        if (i == NO_TRK) begin
          fail({what, ": request"}, "put back", "no transition");
          continue;
        end
        k = cfl_of(i);
        if (trcs[i].rec.holder_vld || k == NO_TRK || !cfls[k].ins || !cfls[k].ins_holder)
          fail({what, ": first put-back"}, "no holder, tracker entered as the line's holder",
               k == NO_TRK ? "no conflict unit command" : $sformatf(
               "holder %0b, ins %0b ins_holder %0b", trcs[i].rec.holder_vld, cfls[k].ins,
               cfls[k].ins_holder));
        expect_kept(what, r, e);
        if (line_msgs(msg0, x) != 0)
          fail({what, ": messages of the line"}, "none", $sformatf("%0d", line_msgs(msg0, x)));

        // The answer unpins the way and the next resend runs its row
        pin_answer(what, s, x, way, ans_cst[v], ans_st[v], at);
        if (at == NO_TRK) continue;
        n = put_backs(what, r, trc0, at);
        if (n < 2)
          fail({what, ": put-backs before the answer"}, "2 or more", $sformatf("%0d", n));
        expect_row_after(what, r, at, peer_key(ST_IDLE, code, ans_st[v]));
      end
    end
    expect_no_error();
  endtask

  // A local snoop of a line granted by a tracker in A_GR_X is forwarded to
  // the peer from a snoop-to-peer entry, which pins the way without the line
  // lock. A peer request of the line waits on the granted tracker. When the
  // stale WrGo frees that tracker, the lock passes to the request, whose
  // replay finds the way pinned and not pending and is put back until the
  // snoop's answer has written the way. It then runs the row of the line
  // invalid (protocol specification, section 4.5 and rule R4,
  // microarchitecture specification, section 3.4).
  task automatic test_pin_busy_replay();
    int way = 2;

    load_shipped();
    for (int c = 0; c < N_PEER_REQ; c++) begin
      rw_ecode_e code = peer_code(c);
      rw_fst_e   g = (c % 2 == 0) ? FST_E : FST_S;
      rw_addr_t  x = line_at(200 + c, 3);
      string     what;
      rw_sfway_t w;
      rw_evt_t   e;
      rw_evt_t   ew;
      int        h;
      int        s;
      int        r;
      int        trc0;
      int        msg0;
      int        iw;
      int        i;
      int        n;
      int        at;

      what = $sformatf("%s replayed on a way pinned in %s", peer_name(code), fst_name(g));

      // Granted tracker and its line's way
      h = free_trk(KIND_ITRK);
      preset_trk(h, ST_A_GR_X, x, 1'b1);
      t_ent[h].slot  = NO_SLOT_TB;
      t_ent[h].vslot = NO_SLOT_TB;
      t_ent[h].way   = rw_way_t'(way);
      sf_touch(addr_set(x));
      w       = none_way;
      w.tag   = addr_tag(x);
      w.st    = g;
      w.owner = OWNER_W'(h - ITRK_BASE);
      sf_set[addr_set(x)][way] = w;
      drive_inputs();

      // Local snoop past the granted tracker
      s    = free_trk(KIND_SNP_OUT);
      msg0 = msgs.size();
      push(SRC_FAB_SNP, new_evt(EV_A_F_SNPU, x));
      run(SETTLE);
      w = sf_set[addr_set(x)][way];
      if (s == NO_TRK || !t_vld[s] || t_state[s] != ST_SO_SNP || !c_act[s] || c_hold[s] ||
          count_msg(msg0, OQ_LNK_SNP, OP_SNP_UNIQUE) != 1 || w.tag != addr_tag(x) || w.st != g ||
          !w.pin || w.pend || !c_hold[h])
        fail({what, ": snoop past the granted tracker"},
             "entry in SO_SNP without the lock, SnpUnique sent, way pinned, holder kept",
             $sformatf("valid %0b state %0d lock %0b, %0d SnpUnique, way state %0d pin %0b pend %0b",
             t_vld[s], t_state[s], c_hold[s], count_msg(msg0, OQ_LNK_SNP, OP_SNP_UNIQUE), w.st,
             w.pin, w.pend));

      // The request waits on the granted tracker
      r    = free_trk(KIND_ITRK);
      trc0 = trcs.size();
      msg0 = msgs.size();
      e    = peer_req(code, x);
      push(SRC_LNK_REQ, e);
      run(SETTLE);
      expect_wait(what, r, h, trc0, e, peer_key(ST_A_GR_X, code, g));

      // The stale WrGo frees the granted tracker and hands the lock over
      trc0   = trcs.size();
      ew     = trk_evt(EV_A_F_WRGO, h);
      ew.id  = bridge_id(rw_slot_t'((200 + c) % N_SLOT), rw_trk_t'(h));
      ew.cst = CST_I;
      push(SRC_FAB_RSP, ew);
      run(4 * SETTLE);
      iw = trc_from(h, trc0);
      if (iw == NO_TRK || trcs[iw].rec.tidx != tidx(ST_A_GR_X, EV_A_F_WRGO) ||
          !trcs[iw].rec.trk_free || t_vld[h] || c_act[h]) begin
        fail({what, ": stale WrGo"}, "granted tracker and its lock freed", iw == NO_TRK ?
             "no transition" : $sformatf("%03h trk_free %0b, valid %0b lock %0b",
             trcs[iw].rec.tidx, trcs[iw].rec.trk_free, t_vld[h], c_act[h]));
        continue;
      end
      i = trc_from(r, iw + 1);
      if (i == NO_TRK) begin
        fail({what, ": replay"}, "put back", "no transition");
        continue;
      end
      expect_kept(what, r, e);
      if (line_msgs(msg0, x) != 0)
        fail({what, ": messages of the line"}, "none", $sformatf("%0d", line_msgs(msg0, x)));

      // The answer unpins the way and the next resend runs its row
      pin_answer(what, s, x, way, CST_I, FST_I, at);
      if (at == NO_TRK) continue;
      n = put_backs(what, r, iw + 1, at);
      if (n < 2) fail({what, ": put-backs before the answer"}, "2 or more", $sformatf("%0d", n));
      expect_row_after(what, r, at, peer_key(ST_IDLE, code, FST_I));
    end
    expect_no_error();
  endtask

  // A new request that finds a holder goes to the table even when its way is
  // pinned, by a snoop forwarded past a granted tracker or by the holder's
  // own read, and the row makes it wait (microarchitecture specification,
  // section 3.4)
  task automatic test_pin_holder_wait();
    load_shipped();
    for (int v = 0; v < 2; v++) begin
      for (int c = 0; c < N_PEER_REQ; c++) begin
        rw_ecode_e code = peer_code(c);
        rw_state_t hs = (v == 0) ? ST_A_GR_X : ST_A_RD;
        rw_fst_e   st = (v == 0) ? FST_E : FST_I;
        rw_addr_t  x = line_at(300 + 8 * v + c, 3);
        string     what;
        rw_sfway_t w;
        rw_evt_t   e;
        int        h;
        int        r;
        int        trc0;
        int        msg0;

        what = $sformatf("new %s, holder in state %0d, way pinned in %s", peer_name(code), hs,
                         fst_name(st));

        // The snoop entry takes no part in the request's lookup, so only its
        // pin is set up
        h = free_trk(KIND_ITRK);
        preset_trk(h, hs, x, 1'b1);
        t_ent[h].way = rw_way_t'(3);
        sf_touch(addr_set(x));
        w       = none_way;
        w.tag   = addr_tag(x);
        w.st    = st;
        w.pin   = 1'b1;
        w.owner = OWNER_W'(h - ITRK_BASE);
        sf_set[addr_set(x)][3] = w;
        drive_inputs();

        r    = free_trk(KIND_ITRK);
        trc0 = trcs.size();
        msg0 = msgs.size();
        e    = peer_req(code, x);
        push(SRC_LNK_REQ, e);
        run(2 * SETTLE);
        expect_wait(what, r, h, trc0, e, peer_key(hs, code, st));
        if (line_msgs(msg0, x) != 0)
          fail({what, ": messages of the line"}, "none", $sformatf("%0d", line_msgs(msg0, x)));
        if (!t_vld[h] || t_state[h] != hs || !c_hold[h])
          fail({what, ": holder"}, $sformatf("valid in state %0d with the lock", hs), $sformatf(
               "valid %0b state %0d lock %0b", t_vld[h], t_state[h], c_hold[h]));
      end
    end
    expect_no_error();
  endtask

  // Transition i of request r parked it on the way's owner o without a row.
  // It holds the line lock, entered as the line's holder when new.
  task automatic expect_pend_park(string what, int r, int o, int i, bit is_new);
    int k = cfl_of(i);
    if (trcs[i].rec.tent != '0 || trcs[i].rec.bad_row || trcs[i].rec.sf_wr || k == NO_TRK ||
        !cfls[k].park || cfls[k].on != o || cfls[k].resend || cfls[k].waits ||
        (is_new && !cfls[k].ins_holder))
      fail({what, ": park"}, $sformatf("parked on the owner %0d without a row%s", o,
           is_new ? ", entered as the line's holder" : ""), k == NO_TRK ? $sformatf(
           "key %03h row %0b, no conflict unit command", trcs[i].rec.tidx,
           trcs[i].rec.tent != '0) : $sformatf(
           "key %03h row %0b, park %0b on %0d, resend %0b wait %0b ins_holder %0b",
           trcs[i].rec.tidx, trcs[i].rec.tent != '0, cfls[k].park, cfls[k].on, cfls[k].resend,
           cfls[k].waits, cfls[k].ins_holder));
    if (c_on[r] != o || c_pline[r] || !c_act[r] || !c_hold[r] || !t_vld[r] ||
        t_state[r] != ST_IDLE || c_wrsd[r])
      fail({what, ": request"}, $sformatf(
           "parked on %0d, holding the line lock, state 0, no resend pending", o), $sformatf(
           "on %0d line %0b, lock %0b, valid %0b state %0d, resend %0b", c_on[r], c_pline[r],
           c_act[r] && c_hold[r], t_vld[r], t_state[r], c_wrsd[r]));
    if (trc_from(r, i + 1) != NO_TRK)
      fail({what, ": transitions while parked"}, "none", $sformatf(
           "key %03h", trcs[trc_from(r, i + 1)].rec.tidx));
    if (t_state[o] != ST_A_RD_V)
      fail({what, ": owner state"}, $sformatf("%0d", ST_A_RD_V), $sformatf("%0d", t_state[o]));
  endtask

  // A request whose way is pinned and pending parks on the way's owner as
  // before: a new one of every code, and the resend of one put back for a
  // snoop's pin that finds the way taken as a victim meanwhile
  // (microarchitecture specification, section 3.4)
  task automatic test_pin_pend_park();
    rw_addr_t y;
    rw_addr_t x;
    rw_evt_t  e;
    string    what;
    int       o;
    int       r;
    int       s;
    int       trc0;
    int       msg0;
    int       i;
    int       at;

    load_shipped();
    for (int c = 0; c < N_PEER_REQ; c++) begin
      rw_ecode_e code = peer_code(c);

      what = $sformatf("new %s of a pending way", peer_name(code));
      o    = free_trk(KIND_ITRK);
      y    = vic_owner(o, ST_A_RD_V, 400 + c, rw_slot_t'((400 + c) % N_SLOT), CST_E);
      drive_inputs();

      r    = free_trk(KIND_ITRK);
      trc0 = trcs.size();
      msg0 = msgs.size();
      e    = peer_req(code, y);
      push(SRC_LNK_REQ, e);
      run(2 * SETTLE);
      i = trc_from(r, trc0);
      if (i == NO_TRK) begin
        fail({what, ": request"}, "parked", "no transition");
        continue;
      end
      expect_pend_park(what, r, o, i, 1'b1);
      expect_saved(what, r, e);
      if (line_msgs(msg0, y) != 0)
        fail({what, ": messages of the line"}, "none", $sformatf("%0d", line_msgs(msg0, y)));
    end

    // The filter then shows the way as the pending victim of o, as after the
    // snoop's answer and o's read of another line of the set
    what = "resend of a put-back request on a way taken as a victim";
    x    = line_at(420, 91);
    s    = free_trk(KIND_SNP_OUT);
    pin_snoop(s, x, 1, FST_E);
    drive_inputs();
    r    = free_trk(KIND_ITRK);
    trc0 = trcs.size();
    e    = peer_req(EV_A_L_RDS, x);
    push(SRC_LNK_REQ, e);
    run(2 * SETTLE);
    at = trcs.size();
    if (put_backs(what, r, trc0, at) == 0) fail({what, ": put-back"}, "1 or more", "none");
    o = free_trk(KIND_ITRK);
    vic_preset(o, ST_A_RD_V, line_at(420, 3), x, 1, rw_slot_t'(420 % N_SLOT), CST_E);
    drive_inputs();
    run(3 * SETTLE);
    i = NO_TRK;
    for (int k = at; k < trcs.size(); k++) if (int'(trcs[k].rec.trk) == r) i = k;
    if (i == NO_TRK) begin
      fail({what, ": resend"}, "parked", "no transition");
    end else begin
      void'(put_backs(what, r, at, i));
      expect_pend_park(what, r, o, i, 1'b0);
    end
    expect_saved(what, r, e);
    expect_no_error();
  endtask

  // Snoop s of line x runs a row of state 0 keyed on the filter state st and
  // is never put back. A SnpShared of a shared line is answered at once with
  // state S, and every other snoop is forwarded to the peer from its entry.
  // Returns the entry kept, or NO_TRK.
  task automatic expect_snoop_run(string what, int s, rw_addr_t x, int trc0, int msg0,
                                  rw_ecode_e code, rw_fst_e st, output int kept);
    rw_tidx_t key = tidx(ST_IDLE, rw_ecode_e'(code + st));
    bit       answer = code == EV_A_F_SNPS && st == FST_S;
    rw_op_e   fwd_op = (code == EV_A_F_SNPS) ? OP_SNP_SHARED : OP_SNP_UNIQUE;
    int       i = NO_TRK;
    int       n = 0;
    int       k;

    kept = NO_TRK;
    for (int j = trc0; j < trcs.size(); j++) begin
      if (trcs[j].rec.addr == x && (s == NO_TRK || int'(trcs[j].rec.trk) == s)) begin
        if (i == NO_TRK) i = j;
        n++;
      end
    end
    if (i == NO_TRK) begin
      fail({what, ": snoop"}, $sformatf("the row at %03h", key), "no transition");
      return;
    end
    k = cfl_of(i);
    if (n != 1 || trcs[i].rec.tidx != key || trcs[i].rec.tent == '0 || trcs[i].rec.bad_row ||
        (k != NO_TRK && (cfls[k].resend || cfls[k].waits || cfls[k].park)))
      fail({what, ": snoop"}, $sformatf("one transition, the row at %03h, no resend", key),
           $sformatf("%0d, first %03h row %0b bad_row %0b, %s", n, trcs[i].rec.tidx,
           trcs[i].rec.tent != '0, trcs[i].rec.bad_row, k == NO_TRK ? "no conflict unit command" :
           $sformatf("resend %0b wait %0b park %0b", cfls[k].resend, cfls[k].waits,
           cfls[k].park)));
    if (answer) begin
      if (count_msg(msg0, OQ_FAB_RSP, OP_SNP_RSP) != 1 || count_msg(msg0, OQ_LNK_SNP, fwd_op) != 0)
        fail({what, ": answer"}, "SnpRsp at once, nothing on the link", $sformatf(
             "%0d SnpRsp, %0d link snoops", count_msg(msg0, OQ_FAB_RSP, OP_SNP_RSP),
             count_msg(msg0, OQ_LNK_SNP, fwd_op)));
      return;
    end
    kept = int'(trcs[i].rec.trk);
    if (count_msg(msg0, OQ_LNK_SNP, fwd_op) != 1 || count_msg(msg0, OQ_FAB_RSP, OP_SNP_RSP) != 0 ||
        !t_vld[kept] || t_state[kept] != ST_SO_SNP)
      fail({what, ": forward"}, "one link snoop, entry in SO_SNP", $sformatf(
           "%0d link snoops, %0d SnpRsp, entry %0d valid %0b state %0d", count_msg(
           msg0, OQ_LNK_SNP, fwd_op), count_msg(msg0, OQ_FAB_RSP, OP_SNP_RSP), kept, t_vld[kept],
           t_state[kept]));
  endtask

  // The peer answers the snoop entries that are still out, which frees them
  task automatic snoop_drain(string what, int s[$]);
    foreach (s[j]) begin
      rw_evt_t e;
      if (s[j] == NO_TRK) continue;
      e     = trk_evt(EV_A_L_SNPRSP, s[j]);
      e.cst = CST_I;
      push(SRC_LNK_RSP, e);
    end
    run(3 * SETTLE);
    foreach (s[j]) begin
      if (s[j] != NO_TRK && t_vld[s[j]])
        fail({what, $sformatf(": snoop entry %0d after its answer", s[j])}, "freed", $sformatf(
             "valid in state %0d", t_state[s[j]]));
    end
  endtask

  // A local snoop never waits for request credit, so one that meets a way
  // pinned by another snoop entry outside the line lock is not put back. A
  // new snoop of a line without a holder and a woken snoop that holds its
  // line each run the row of state 0 and the filter state (protocol
  // specification, section 4.4 and rule R1, microarchitecture specification,
  // sections 3.3 and 3.4).
  task automatic test_pin_snoop();
    rw_ecode_e codes[2] = '{EV_A_F_SNPS, EV_A_F_SNPU};
    rw_fst_e   sts  [3] = '{FST_S, FST_O, FST_E};

    load_shipped();
    for (int k = 0; k < 2; k++) begin
      for (int c = 0; c < 2; c++) begin
        for (int v = 0; v < 3; v++) begin
          bit       woken = k != 0;
          rw_addr_t x = line_at(440 + 8 * k + 3 * c + v, 3);
          string    what;
          int       p;
          int       s = NO_TRK;
          int       kept;
          int       trc0;
          int       msg0;
          int       out[$];

          what = $sformatf("%s %s on a way pinned in %s", woken ? "woken" : "new",
                           codes[c] == EV_A_F_SNPS ? "SnpShared" : "SnpUnique", fst_name(sts[v]));

          // Way pinned by an entry that does not hold the lock
          p = free_trk(KIND_SNP_OUT);
          pin_snoop(p, x, 5, sts[v]);

          // A parked snoop that the release of the line's last holder made
          // the holder, with its wake pending
          if (woken) begin
            s = free_trk(KIND_SNP_OUT);
            preset_trk(s, ST_IDLE, x, 1'b1);
            t_ent[s].code = codes[c];
            c_wsnp[s]     = 1'b1;
          end
          trc0 = trcs.size();
          msg0 = msgs.size();
          drive_inputs();
          if (!woken) push(SRC_FAB_SNP, new_evt(codes[c], x));
          run(3 * SETTLE);

          expect_snoop_run(what, s, x, trc0, msg0, codes[c], sts[v], kept);
          out.push_back(p);
          if (kept != NO_TRK) out.push_back(kept);
          snoop_drain(what, out);
        end
      end
    end
    expect_no_error();
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "stream";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors   = 0;
    cycle    = 0;
    none_way = '0;

    do_reset();
    base_table();
    if (test_name != "table_window") load_table();

    case (test_name)
      "table_window":        test_table_window();
      "stream":              test_stream();
      "stall_trk":           test_stall_trk();
      "stall_set":           test_stall_set();
      "stall_line":          test_stall_line();
      "admit_afull":         test_admit_afull();
      "admit_rsp_class":     test_admit_rsp_class();
      "admit_snp_class":     test_admit_snp_class();
      "admit_trk":           test_admit_trk();
      "admit_slot":          test_admit_slot();
      "admit_esc":           test_admit_esc();
      "admit_quiesce":       test_admit_quiesce();
      "priority":            test_priority();
      "starvation":          test_starvation();
      "frel_tx":             test_frel_tx();
      "frel_ack":            test_frel_ack();
      "frel_interlock":      test_frel_interlock();
      "frel_own":            test_frel_own();
      "woke_key":            test_woke_key();
      "woke_past":           test_woke_past();
      "wake_pend":           test_wake_pend();
      "absent_snoop":        test_absent_snoop();
      "bad_row":             test_bad_row();
      "undef_rows":          test_undef_rows();
      "reset":               test_reset();
      "undef_wakes":         test_undef_wakes();
      "arr_clear":           test_arr_clear();
      "lnk_agent_err":       test_lnk_agent_err();
      "resend_moved":        test_resend_moved();
      "err_new":             test_err_new();
      "err_woke":            test_err_woke();
      "err_misfit":          test_err_misfit();
      "err_plost":           test_err_plost();
      "sf_set_trk":          test_sf_set_trk();
      "vic_lost":            test_vic_lost();
      "vic_lost_err":        test_vic_lost_err();
      "vic_snooped":         test_vic_snooped();
      "vic_lost_snoop":      test_vic_lost_snoop();
      "vic_plost_snoop":     test_vic_plost_snoop();
      "vic_err_wb":          test_vic_err_wb();
      "plost_snoop_way":     test_plost_snoop_way();
      "vic_lost_shared":     test_vic_lost_shared();
      "vic_err_read":        test_vic_err_read();
      "vic_err_lost":        test_vic_err_lost();
      "vic_psn_grant":       test_vic_psn_grant();
      "vic_psn_answer":      test_vic_psn_answer();
      "vic_snoop_grant":     test_vic_snoop_grant();
      "vic_snoop_grant_err": test_vic_snoop_grant_err();
      "vic_keep_realloc":    test_vic_keep_realloc();
      "vic_wb_order":        test_vic_wb_order();
      "vic_grant_parked":    test_vic_grant_parked();
      "pin_busy_new":        test_pin_busy_new();
      "pin_busy_replay":     test_pin_busy_replay();
      "pin_holder_wait":     test_pin_holder_wait();
      "pin_pend_park":       test_pin_pend_park();
      "pin_snoop":           test_pin_snoop();
      default:               fail("test name", "a known test", test_name);
    endcase

    if (errors == 0) begin
      $display("PASS %s seed=%0d cycles=%0d", test_name, seed, cycle);
    end else begin
      $display("FAIL %s seed=%0d errors=%0d", test_name, seed, errors);
    end
    $finish;
  end

  initial begin
    #20_000_000;
    $display("FAIL %s seed=%0d time-out", test_name, seed);
    $finish;
  end

endmodule
