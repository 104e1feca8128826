// =============================================================================
// rw_trk_bank.sv
// Tracker entries, free lists, ages and sweeps
// =============================================================================

module rw_trk_bank
  import rw_cfg_pkg::*;
  import rw_pkg::*;
#(
  parameter  int BASE  = 0,
  parameter  int CNT0  = 128,
  parameter  int CNT1  = 0,
  parameter  int CNT2  = 0,
  localparam int N     = CNT0 + CNT1 + CNT2,
  localparam int KINDS = (CNT2 > 0) ? 3 : (CNT1 > 0) ? 2 : 1,
  localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Flop state
  output logic      [N-1:0] o_vld,
  output rw_state_t [N-1:0] o_state,
  output logic      [N-1:0] o_rsp_arr,
  output rw_frel_e  [N-1:0] o_frel,

  // Allocation
  output logic    [KINDS-1:0] o_avail,
  output rw_trk_t [KINDS-1:0] o_free_id,
  input  logic    [KINDS-1:0] i_alloc,

  // Entry read, raised only for a tracker of this bank
  input  logic        i_rd_vld,
  input  rw_trk_t     i_rd_trk,
  input  logic        i_rd_to,
  input  rw_trk_t     i_rd_to_trk,
  input  logic        i_rd_to_offer,
  output rw_trk_ent_t o_rd_ent,
  output rw_epoch_t   o_rd_epoch,

  // Commit writes
  input logic        i_wr_vld,
  input rw_trk_t     i_wr_trk,
  input rw_trk_ent_t i_wr_ent,
  input logic        i_st_vld,
  input rw_trk_t     i_st_trk,
  input rw_state_t   i_st_state,
  input rw_frel_e    i_st_frel,
  input logic        i_free_vld,
  input rw_trk_t     i_free_trk,
  input logic        i_ret_vld,
  input rw_trk_t     i_ret_trk,
  input logic        i_frel_vld,
  input rw_trk_t     i_frel_trk,

  // Response-arrived flag
  input logic    [1:0] i_arr_vld,
  input rw_trk_t [1:0] i_arr_trk,
  input logic          i_arr_clr_vld,
  input rw_trk_t       i_arr_clr_trk,

  // Ages, timeouts and escalation
  input  logic      [15:0] i_to_epoch,
  input  logic      [ 3:0] i_to_limit,
  input  logic      [ 3:0] i_esc_limit,
  output logic             o_to_vld,
  output rw_trk_t          o_to_trk,
  output rw_epoch_t        o_to_epoch,
  input  logic             i_to_pop,
  output logic             o_esc,

  // Peer-lost sweep
  input  logic    i_peer_lost,
  output logic    o_pl_vld,
  output rw_trk_t o_pl_trk,
  input  logic    i_pl_pop,

  // Idle status
  output logic [KINDS-1:0] o_idle
);

  // ---------------------------------------------------------------------------
  // Layout
  // ---------------------------------------------------------------------------

  localparam int AGE_W = 4;
  localparam int PRESCALE_W = 16;
  localparam int ENT_W = $bits(rw_trk_ent_t);
  localparam int OFS_W = TRK_IDX_W + 1;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [AGE_W-1:0] age_t;

  localparam age_t AGE_MAX = '1;


  function automatic int kind_cnt(int kind);
    case (kind)
      0:       kind_cnt = CNT0;
      1:       kind_cnt = CNT1;
      default: kind_cnt = CNT2;
    endcase
  endfunction

  function automatic int kind_first(int kind);
    kind_first = 0;
    for (int k = 0; k < kind; k++) begin
      kind_first += kind_cnt(k);
    end
  endfunction

  // A global ID below BASE wraps to a large offset, so one compare covers
  // both ends of the range.
  function automatic logic [OFS_W-1:0] trk_offset(rw_trk_t trk);
    trk_offset = {1'b0, trk} - OFS_W'(BASE);
  endfunction

  function automatic logic is_mine(rw_trk_t trk);
    is_mine = trk_offset(trk) < OFS_W'(N);
  endfunction

  function automatic idx_t to_idx(rw_trk_t trk);
    to_idx = idx_t'(trk_offset(trk));
  endfunction

  function automatic rw_trk_t to_trk(idx_t idx);
    to_trk = rw_trk_t'(BASE) + rw_trk_t'(idx);
  endfunction

  function automatic logic [N-1:0] hot(logic vld, rw_trk_t trk);
    hot = '0;
    if (vld && is_mine(trk)) begin
      hot[to_idx(trk)] = 1'b1;
    end
  endfunction

  function automatic logic names(logic vld, rw_trk_t trk, idx_t idx);
    names = vld && is_mine(trk) && (to_idx(trk) == idx);
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  logic      [         N-1:0] vld_r;
  logic      [         N-1:0] vld_nxt;
  rw_state_t [         N-1:0] state_r;
  rw_frel_e  [         N-1:0] frel_r;
  logic      [         N-1:0] arr_r;
  logic      [         N-1:0] arr_nxt;
  logic      [         N-1:0] stamped_r;
  logic      [         N-1:0] stale_r;
  logic      [         N-1:0] stale_nxt;
  logic      [         N-1:0] pl_taken_r;
  logic      [PRESCALE_W-1:0] prescale_r;
  logic      [PRESCALE_W-1:0] prescale_nxt;
  rw_epoch_t                  epoch_r;
  rw_epoch_t                  epoch_nxt;
  idx_t                       sweep_r;
  idx_t                       sweep_nxt;
  logic                       judge_r;
  idx_t                       judge_idx_r;
  logic                       judge_touch_r;
  logic                       to_vld_r;
  logic                       to_vld_nxt;
  idx_t                       to_idx_r;
  idx_t                       to_idx_nxt;
  rw_epoch_t                  to_epoch_r;
  rw_epoch_t                  to_epoch_nxt;
  logic                       to_moved_r;
  logic                       to_moved_nxt;
  logic                       pl_vld_r;
  logic                       pl_vld_nxt;
  idx_t                       pl_idx_r;
  idx_t                       pl_idx_nxt;
  logic                       pl_prev_r;
  logic                       esc_r;
  logic                       esc_nxt;
  logic                       esc_seen_r;
  logic                       esc_seen_nxt;

  // ---------------------------------------------------------------------------
  // Port decode
  // ---------------------------------------------------------------------------

  logic      [         N-1:0] alloc_hot;
  logic      [         N-1:0] st_hot;
  logic      [         N-1:0] free_hot;
  logic      [         N-1:0] arr_set;
  logic      [         N-1:0] arr_clr;
  idx_t      [     KINDS-1:0] kind_free;

  assign st_hot = hot(i_st_vld, i_st_trk);
  assign free_hot = hot(
      i_free_vld, i_free_trk
  ) | hot(
      i_ret_vld, i_ret_trk
  ) | hot(
      i_frel_vld, i_frel_trk
  );
  assign arr_set = hot(i_arr_vld[0], i_arr_trk[0]) | hot(i_arr_vld[1], i_arr_trk[1]);
  assign arr_clr = hot(i_arr_clr_vld, i_arr_clr_trk);

  // A state write or a free of one entry, compared by index
  function automatic logic touched(idx_t idx);
    touched = names(i_st_vld, i_st_trk, idx) || names(i_free_vld, i_free_trk, idx) ||
        names(i_ret_vld, i_ret_trk, idx) || names(i_frel_vld, i_frel_trk, idx);
  endfunction

  // ---------------------------------------------------------------------------
  // Free entry offer
  // ---------------------------------------------------------------------------

  // The offer for the next cycle is picked from the entries free after this
  // cycle's frees, once with and once without the entry offered now, and the
  // allocation only chooses between the two. Select then sees flops.
  for (genvar k = 0; k < KINDS; k++) begin : g_kind
    localparam int FIRST = kind_first(k);
    localparam int CNT = kind_cnt(k);
    localparam int KW = (CNT > 1) ? $clog2(CNT) : 1;

    logic           offer_vld_r;
    idx_t           offer_idx_r;
    logic           idle_r;
    logic [CNT-1:0] open_map;
    logic [CNT-1:0] offered;
    logic [ KW-1:0] offer_ofs;
    logic           keep_vld;
    logic [ KW-1:0] keep_ofs;
    logic           next_vld;
    logic [ KW-1:0] next_ofs;

    // A free entry named by a link header that the engine has not yet taken
    // is not offered, or the header would run on the entry's next occupant.
    // A header whose commit frees its own entry clears the flag in the same
    // edge, so that entry is offered as early as any other.
    assign open_map  = (~vld_r[FIRST+:CNT] | free_hot[FIRST+:CNT]) & ~arr_nxt[FIRST+:CNT];

    assign offer_ofs = KW'(offer_idx_r - idx_t'(FIRST));

    always_comb begin
      offered            = '0;
      offered[offer_ofs] = offer_vld_r;
    end

    rw_prio_enc #(
      .W(CNT)
    ) u_keep (
      .i_vec(open_map),
      .o_vld(keep_vld),
      .o_idx(keep_ofs)
    );

    rw_prio_enc #(
      .W(CNT)
    ) u_next (
      .i_vec(open_map & ~offered),
      .o_vld(next_vld),
      .o_idx(next_ofs)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        offer_vld_r <= 1'b1;
        offer_idx_r <= idx_t'(FIRST);
      end else if (i_alloc[k]) begin
        offer_vld_r <= next_vld;
        offer_idx_r <= idx_t'(FIRST) + idx_t'(next_ofs);
      end else begin
        offer_vld_r <= keep_vld;
        offer_idx_r <= idx_t'(FIRST) + idx_t'(keep_ofs);
      end
    end

    // The idle flag is formed from the next valid bits, so the port is
    // driven by a flop and not by a wide reduction of the valid flops
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        idle_r <= 1'b1;
      end else begin
        idle_r <= ~|vld_nxt[FIRST+:CNT];
      end
    end

    assign kind_free[k] = offer_idx_r;
    assign o_avail[k]   = offer_vld_r;
    assign o_free_id[k] = to_trk(offer_idx_r);
    assign o_idle[k]    = idle_r;
  end

  always_comb begin
    alloc_hot = '0;
    for (int k = 0; k < KINDS; k++) begin
      if (i_alloc[k]) begin
        alloc_hot[kind_free[k]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Epoch number
  // ---------------------------------------------------------------------------

  logic epoch_tick;

  assign epoch_tick = (i_to_epoch != '0) && (prescale_r >= i_to_epoch - 1'b1);

  always_comb begin
    if (epoch_tick || (i_to_epoch == '0)) begin
      prescale_nxt = '0;
    end else begin
      prescale_nxt = prescale_r + 1'b1;
    end
    epoch_nxt = epoch_tick ? epoch_r + 1'b1 : epoch_r;
  end

  // ---------------------------------------------------------------------------
  // Stamp file and sweep
  // ---------------------------------------------------------------------------

  // The engine reads the stamp with the entry read of a timeout event. Its
  // read takes the port from the sweep, which then repeats its word. The
  // candidate's read always names the offer register, so its address comes
  // from that flop through one select, and the pick's tracker ID, which
  // reaches both banks late in the cycle, stays off the macro pins.
  logic      eng_reg;
  logic      eng_rd;
  idx_t      reg_or_sweep;
  idx_t      stamp_raddr;
  rw_epoch_t stamp_rd;

  assign eng_reg      = i_rd_to && is_mine(i_rd_to_trk);
  assign eng_rd       = i_rd_to_offer || eng_reg;
  assign reg_or_sweep = eng_reg ? to_idx(i_rd_to_trk) : sweep_r;
  assign stamp_raddr  = i_rd_to_offer ? to_idx_r : reg_or_sweep;

  // The stamp file is small, but in flops every word pays a hold multiplexer
  // and a read multiplexer, so it takes a register file.
  //
  // The file reads in every cycle, reset included. An enable taken from reset
  // reached the macro pin through the port buffer alone and missed hold at
  // the fast corner. A word read in reset is never used, because the judge
  // flag and the timeout offer are clear in the first cycle after it, and the
  // engine takes the read epoch only for a read it issued.
  rw_ram_1r1w #(
    .DEPTH(N),
    .WIDTH(EPOCH_W),
    .STORE(rw_ram_pkg::STORE_MACRO)
  ) u_stamp (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_re   (1'b1),
    .i_raddr(stamp_raddr),
    .o_rdata(stamp_rd),
    .i_we   (i_st_vld && is_mine(i_st_trk)),
    .i_waddr(to_idx(i_st_trk)),
    .i_wdata(epoch_nxt)
  );

  // A due entry that finds the offer register full stops the sweep, which
  // reads it again until it is loaded. The word read meanwhile is dropped.
  logic sweep_wait;

  always_comb begin
    sweep_nxt = sweep_r;
    if (sweep_wait) begin
      sweep_nxt = judge_idx_r;
    end else if (!eng_rd) begin
      sweep_nxt = (sweep_r == idx_t'(N - 1)) ? '0 : sweep_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Judgement
  // ---------------------------------------------------------------------------

  // The word read in the previous cycle is judged against the flops of now.
  // A write or free of the entry in either cycle makes the word stale, so the
  // entry is left to the next pass.
  logic      [N-1:0] judge_hot;
  logic              judge_stamped;
  logic              judge_stale;
  logic              judge_spent;
  rw_epoch_t         age_raw;
  age_t              age;
  logic              judge_ok;
  logic              judge_old;
  logic              to_due;
  logic              esc_hit;
  logic              pass_end;
  logic              flag_spent_rd;
  logic              flag_old_rd;

  // One decode of the judged index serves every flag read and the stale bit
  always_comb begin
    judge_hot              = '0;
    judge_hot[judge_idx_r] = 1'b1;
  end

  assign judge_stamped = |(stamped_r & judge_hot);
  assign judge_stale = |(stale_r & judge_hot);
  assign judge_spent = !judge_stale && flag_spent_rd;

  assign age_raw = epoch_r - stamp_rd;
  assign judge_ok = judge_r && !judge_touch_r && !touched(judge_idx_r);
  assign judge_old = (!judge_stale && flag_old_rd) || (age_raw >= rw_epoch_t'(AGE_MAX));
  assign age = judge_old ? AGE_MAX : age_t'(age_raw);

  // The entry in the offer register is never due. It is marked spent when it
  // is loaded, but a state write while it is offered clears that, and a
  // reload in the cycle of its take would raise the timeout twice. This also
  // keeps the sweep off its own offer.
  assign to_due = judge_ok && judge_stamped && !judge_spent && (i_to_limit != '0) &&
                  (age >= i_to_limit) && !(to_vld_r && (to_idx_r == judge_idx_r));

  assign esc_hit = judge_ok && judge_stamped && (int'(judge_idx_r) < CNT0) && (i_esc_limit != '0) &&
                   (age >= i_esc_limit);

  assign pass_end = judge_r && (judge_idx_r == idx_t'(N - 1)) && !sweep_wait;

  // ---------------------------------------------------------------------------
  // Timeout offer
  // ---------------------------------------------------------------------------

  // A state write of the offered entry leaves the offer in place and gives
  // it the complement of the new stamp, so the engine finds the epoch moved
  // on even after the epoch number has wrapped. Only a free clears it.
  logic to_free;
  logic to_written;
  logic to_load;
  logic to_spend;

  assign to_free = to_vld_r && (names(
      i_free_vld, i_free_trk, to_idx_r
  ) || names(
      i_ret_vld, i_ret_trk, to_idx_r
  ) || names(
      i_frel_vld, i_frel_trk, to_idx_r
  ));
  assign to_written = to_vld_r && names(i_st_vld, i_st_trk, to_idx_r);
  assign to_load = !to_vld_r || i_to_pop || to_free;
  assign to_spend = i_to_pop && !to_moved_r && !to_written;
  assign sweep_wait = to_due && !to_load;

  always_comb begin
    to_vld_nxt   = to_vld_r;
    to_idx_nxt   = to_idx_r;
    to_epoch_nxt = to_epoch_r;
    to_moved_nxt = to_moved_r || to_written;
    if (to_load) begin
      to_vld_nxt   = to_due;
      to_idx_nxt   = judge_idx_r;
      to_epoch_nxt = stamp_rd;
      to_moved_nxt = 1'b0;
    end else if (to_written) begin
      to_epoch_nxt = ~epoch_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Flag file
  // ---------------------------------------------------------------------------

  // The spent and old bits are set only by the judgement and read only by
  // it, so they sit in a register file that the sweep reads beside the stamp
  // and the judgement writes back. The clear of a state write or an
  // allocation cannot reach the file in its own cycle, so each entry keeps a
  // stale bit that marks its word as cleared until the next judgement.
  //
  // An entry judged in one cycle is never read by the sweep in the same
  // cycle, so the file's read never meets its own write.
  rw_ram_1r1w #(
    .DEPTH(N),
    .WIDTH(2),
    .STORE(rw_ram_pkg::STORE_MACRO)
  ) u_flag (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_re   (1'b1),
    .i_raddr(sweep_r),
    .o_rdata({flag_spent_rd, flag_old_rd}),
    .i_we   (judge_ok),
    .i_waddr(judge_idx_r),
    .i_wdata({judge_spent || (to_load && to_due), judge_old})
  );

  // ---------------------------------------------------------------------------
  // Peer-lost sweep
  // ---------------------------------------------------------------------------

  logic [N-1:0] busy;
  logic [N-1:0] pl_due;
  logic         pl_drop;
  logic         pl_load;
  logic         pl_cand_vld;
  idx_t         pl_cand_idx;
  logic [N-1:0] pl_take;

  // An entry in state 0 is offered only once it leaves that state, because
  // a waiting request woken after the loss still starts its transaction and
  // needs its event then. Entries allocated after the loss are offered too.
  // An entry whose link response or data header was received before the
  // loss is offered only after the engine has taken that header. Offered
  // first, its event would free the entry and the header would then run on
  // the freed entry and answer the local side a second time.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      busy[i] = state_r[i] != ST_IDLE;
    end
  end

  // Every busy entry is valid and was allocated since reset, so its taken
  // bit is defined. Nothing is taken before the loss, and the loss is held
  // until reset, so from the cycle after it the entries owed an offer are
  // the valid ones not yet taken.
  assign pl_due = {N{pl_prev_r}} & ~pl_taken_r & busy & ~arr_r & ~free_hot;

  rw_prio_enc #(
    .W(N)
  ) u_pl_pick (
    .i_vec(pl_due),
    .o_vld(pl_cand_vld),
    .o_idx(pl_cand_idx)
  );

  assign pl_drop = pl_vld_r && (names(
      i_free_vld, i_free_trk, pl_idx_r
  ) || names(
      i_ret_vld, i_ret_trk, pl_idx_r
  ) || names(
      i_frel_vld, i_frel_trk, pl_idx_r
  ));
  assign pl_load = ~pl_vld_r | i_pl_pop | pl_drop;

  always_comb begin
    pl_vld_nxt = pl_vld_r;
    pl_idx_nxt = pl_idx_r;
    pl_take    = '0;
    if (pl_load) begin
      pl_vld_nxt = pl_cand_vld;
      pl_idx_nxt = pl_cand_idx;
      if (pl_cand_vld) begin
        pl_take[pl_cand_idx] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry update
  // ---------------------------------------------------------------------------

  logic [N-1:0] clear;
  logic [N-1:0] entry_en;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      clear[i]    = !i_rst_n || alloc_hot[i] || free_hot[i];
      entry_en[i] = clear[i] || (st_hot[i] && vld_r[i]);
      vld_nxt[i]  = (vld_r[i] & ~free_hot[i]) | alloc_hot[i];

      // The flag follows the headers, not the entry. An allocation or a free
      // leaves it alone, because a header that names a free entry is still
      // queued and clears it when the engine takes it. A new arrival wins.
      arr_nxt[i] = (arr_r[i] & ~arr_clr[i]) | arr_set[i];

      // The stale bit follows the entry's gate, which a reset opens too
      stale_nxt[i] = entry_en[i] || (stale_r[i] && !(judge_ok && judge_hot[i]));
    end
  end

  // A free entry is idle and unarmed. A link header that names it is then
  // keyed in state 0, and a stray CompAck finds no arming. Each entry's state,
  // release and stamped bit sit behind a clock gate of their own, which also
  // takes the reset. A free clears the stamped bit as well, so it is read
  // without the valid bit.
  for (genvar i = 0; i < N; i++) begin : g_entry
    rw_trk_entry u_entry (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (entry_en[i]),
      .i_clear  (clear[i]),
      .i_state  (i_st_state),
      .i_frel   (i_st_frel),
      .o_stamped(stamped_r[i]),
      .o_state  (state_r[i]),
      .o_frel   (frel_r[i])
    );
  end

  always_ff @(posedge i_clk) begin
    pl_taken_r <= pl_take | (pl_taken_r & ~alloc_hot);
  end

  // ---------------------------------------------------------------------------
  // Escalation
  // ---------------------------------------------------------------------------

  // The flag is set by any judged hit and kept to the end of a pass with one
  always_comb begin
    if (pass_end) begin
      esc_nxt      = esc_seen_r || esc_hit;
      esc_seen_nxt = 1'b0;
    end else begin
      esc_nxt      = esc_r || esc_hit;
      esc_seen_nxt = esc_seen_r || esc_hit;
    end
    esc_nxt = esc_nxt && (i_esc_limit != '0);
  end

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r         <= '0;
      arr_r         <= '0;
      prescale_r    <= '0;
      epoch_r       <= '0;
      sweep_r       <= '0;
      judge_r       <= 1'b0;
      judge_idx_r   <= '0;
      judge_touch_r <= 1'b0;
      to_vld_r      <= 1'b0;
      to_idx_r      <= '0;
      to_moved_r    <= 1'b0;
      pl_vld_r      <= 1'b0;
      pl_idx_r      <= '0;
      pl_prev_r     <= 1'b0;
      esc_r         <= 1'b0;
      esc_seen_r    <= 1'b0;
    end else begin
      vld_r         <= vld_nxt;
      arr_r         <= arr_nxt;
      prescale_r    <= prescale_nxt;
      epoch_r       <= epoch_nxt;
      sweep_r       <= sweep_nxt;
      judge_r       <= !eng_rd && !sweep_wait;
      judge_idx_r   <= sweep_r;
      judge_touch_r <= touched(sweep_r);
      to_vld_r      <= to_vld_nxt;
      to_idx_r      <= to_idx_nxt;
      to_moved_r    <= to_moved_nxt;
      pl_vld_r      <= pl_vld_nxt;
      pl_idx_r      <= pl_idx_nxt;
      pl_prev_r     <= i_peer_lost;
      esc_r         <= esc_nxt;
      esc_seen_r    <= esc_seen_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    to_epoch_r <= to_epoch_nxt;
    stale_r    <= stale_nxt;
  end

  // ---------------------------------------------------------------------------
  // Entry register file
  // ---------------------------------------------------------------------------

  logic [ENT_W-1:0] rd_data;

  rw_ram_1r1w #(
    .DEPTH(N),
    .WIDTH(ENT_W),
    .STORE(rw_ram_pkg::STORE_MACRO)
  ) u_ent (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_re   (i_rd_vld),
    .i_raddr(to_idx(i_rd_trk)),
    .o_rdata(rd_data),
    .i_we   (i_wr_vld & is_mine(i_wr_trk)),
    .i_waddr(to_idx(i_wr_trk)),
    .i_wdata(i_wr_ent)
  );

  assign o_rd_ent   = rw_trk_ent_t'(rd_data);

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign o_vld      = vld_r;
  assign o_state    = state_r;
  assign o_rsp_arr  = arr_r;
  assign o_frel     = frel_r;
  assign o_to_vld   = to_vld_r;
  assign o_to_trk   = to_trk(to_idx_r);
  assign o_to_epoch = to_epoch_r;
  assign o_rd_epoch = stamp_rd;
  assign o_pl_vld   = pl_vld_r;
  assign o_pl_trk   = to_trk(pl_idx_r);
  assign o_esc      = esc_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic free_mine;
  logic ret_mine;
  logic frel_mine;
  logic st_mine;

  assign free_mine = i_free_vld & is_mine(i_free_trk);
  assign ret_mine  = i_ret_vld & is_mine(i_ret_trk);
  assign frel_mine = i_frel_vld & is_mine(i_frel_trk);
  assign st_mine   = i_st_vld & is_mine(i_st_trk);

  for (genvar k = 0; k < KINDS; k++) begin : g_assert_kind
    a_alloc_avail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_alloc[k] || o_avail[k]);

    // The registered offer is a free entry and is there whenever one is free
    // whose response-arrived flag is clear
    a_offer_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_avail[k] || !vld_r[kind_free[k]]);

    a_offer_any :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_avail[k] == |(~vld_r[kind_first(
        k
    )+:kind_cnt(
        k
    )] & ~arr_r[kind_first(
        k
    )+:kind_cnt(
        k
    )]));
  end

  a_free_vld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !free_mine || vld_r[to_idx(i_free_trk)]);

  a_ret_vld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ret_mine || vld_r[to_idx(i_ret_trk)]);

  a_frel_vld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !frel_mine || vld_r[to_idx(i_frel_trk)]);

  a_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((free_mine && ret_mine && (i_free_trk == i_ret_trk)) ||
      (free_mine && frel_mine && (i_free_trk == i_frel_trk)) ||
      (ret_mine && frel_mine && (i_ret_trk == i_frel_trk))));

  a_st_vld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !st_mine || vld_r[to_idx(i_st_trk)]);

  a_wr_vld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr_vld && is_mine(
      i_wr_trk
  )) || vld_r[to_idx(
      i_wr_trk
  )]);

  a_to_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_to_pop || o_to_vld);

  a_to_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      o_to_vld && !i_to_pop && !to_free
  ) || (o_to_vld && (o_to_trk == $past(
      o_to_trk
  ))));

  // Reference spent bits, set by a take and cleared by the entry's gate. An
  // offer is raised only for a stamped entry that is not spent, and the
  // judgement of a spent entry finds its flag word spent.
  logic [N-1:0] spent_ref_r;
  logic         spend_chk_r;
  idx_t         spend_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spent_ref_r <= '0;
      spend_chk_r <= 1'b0;
    end else begin
      for (int i = 0; i < N; i++) begin
        spent_ref_r[i] <= !entry_en[i] && (spent_ref_r[i] || (to_spend && (to_idx_r == idx_t'(i))));
      end
      spend_chk_r <= to_spend;
    end
  end

  always_ff @(posedge i_clk) begin
    spend_idx_r <= to_idx_r;
  end

  a_to_stamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(to_load && to_due) || (stamped_r[judge_idx_r] && !spent_ref_r[judge_idx_r]));

  a_to_spent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(judge_ok && spent_ref_r[judge_idx_r]) || judge_spent);

  // A spent timeout is not loaded again in the cycle of its take
  a_to_retake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !spend_chk_r || !o_to_vld || (to_idx_r != spend_idx_r));

  a_pl_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pl_pop || o_pl_vld);

  // Nothing is taken before the loss, so the sweep stays idle until then
  a_pl_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_peer_lost || (((pl_taken_r & vld_r) == '0) && !pl_vld_r));

  // A received header is taken before its entry's peer-lost event
  a_pl_after_arr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pl_pop || !arr_r[pl_idx_r]);

  a_pl_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      o_pl_vld && !i_pl_pop && !pl_drop
  ) || (o_pl_vld && (o_pl_trk == $past(
      o_pl_trk
  ))));

  a_offer_vld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!o_to_vld || vld_r[to_idx_r]) && (!o_pl_vld || vld_r[pl_idx_r]));

  // Response-arrived flag, against the ports of the cycle before
  logic [N-1:0] arr_clr_r;
  logic [N-1:0] arr_set_r;
  logic [N-1:0] arr_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arr_clr_r  <= '0;
      arr_set_r  <= '0;
      arr_last_r <= '0;
    end else begin
      arr_clr_r  <= arr_clr;
      arr_set_r  <= arr_set;
      arr_last_r <= arr_r;
    end
  end

  // The flag is clear one cycle after the engine takes a header for its
  // entry, whatever the row did, unless another header arrived then
  a_arr_clr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (arr_clr_r & ~arr_set_r & arr_r) == '0);

  a_arr_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (arr_set_r & ~arr_r) == '0);

  a_arr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (~arr_clr_r & ~arr_set_r & (arr_r ^ arr_last_r)) == '0);

  // Free entries
  logic [N-1:0] free_busy;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      free_busy[i] = !vld_r[i] && ((state_r[i] != ST_IDLE) || (frel_r[i] != FREL_NONE));
    end
  end

  a_free_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_busy == '0);

endmodule
