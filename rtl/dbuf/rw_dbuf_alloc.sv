// =============================================================================
// rw_dbuf_alloc.sv
// Data buffer slot allocator with class minimums
// =============================================================================

module rw_dbuf_alloc
  import rw_cfg_pkg::*;
  import rw_pkg::*;
#(
  parameter  int BANKS  = 3,
  parameter  int N_FREE = 4,
  localparam int CNT_W  = SLOT_IDX_W + 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Allocation
  output logic     [3:0] o_avail1,
  output logic     [3:0] o_avail2,
  output rw_slot_t [1:0] o_free_id,
  input  logic           i_alloc_vld,
  input  rw_kind_e       i_alloc_cls,
  input  logic           i_alloc_two,

  // Frees, applied one cycle later
  input logic     [N_FREE-1:0] i_free_vld,
  input rw_slot_t [N_FREE-1:0] i_free_id,

  // State
  output logic [N_SLOT-1:0] o_alloc_map,
  output logic [ CNT_W-1:0] o_used
);

  localparam int ROWS = N_SLOT / BANKS;
  localparam int N_CLS = 4;
  localparam int SUM_W = CNT_W + 2;

  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [SUM_W-1:0] sum_t;

  // ---------------------------------------------------------------------------
  // Search order
  // ---------------------------------------------------------------------------

  // Slots are searched one per bank in turn (0, ROWS, 2*ROWS, 1, ...), so
  // that slots taken in a row land in different banks. A search position is
  // {row, bank}, with unused bank numbers left empty, so a position turns
  // into its slot {bank, row} by wiring alone.
  localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int ROW_W = $clog2(ROWS);
  localparam int POS_N = ROWS << BANK_W;
  localparam int POS_W = ROW_W + BANK_W;

  typedef logic [POS_W-1:0] pos_t;

  function automatic rw_slot_t pos_slot(pos_t pos);
    pos_slot = rw_slot_t'((int'(pos[BANK_W-1:0]) * ROWS) + int'(pos[POS_W-1:BANK_W]));
  endfunction

  function automatic int class_min(int cls);
    case (cls)
      0:       class_min = SLOT_MIN_OUT;
      1:       class_min = SLOT_MIN_IN;
      2:       class_min = SLOT_MIN_SNPOUT;
      default: class_min = SLOT_MIN_SNPIN;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Free map and the two prefetched slots
  // ---------------------------------------------------------------------------

  // A prefetched slot is out of the free map, so the search for the next ones
  // runs from flops alone and never waits for this cycle's allocation. The
  // first slot is the lowest free position and the second the highest, so
  // the two searches are independent trees.
  logic     [N_SLOT-1:0] free_map_r;
  logic     [N_SLOT-1:0] free_map_nxt;
  logic     [       1:0] pre_vld_r;
  rw_slot_t [       1:0] pre_id_r;
  logic     [       1:0] pre_vld_nxt;
  rw_slot_t [       1:0] pre_id_nxt;

  logic     [ POS_N-1:0] search;
  logic     [ POS_N-1:0] search_rev;
  pos_t                  first_pos;
  pos_t                  last_rev;
  pos_t                  last_pos;
  logic                  last_vld;
  logic     [N_SLOT-1:0] first_map;
  logic     [N_SLOT-1:0] second_map;
  rw_slot_t              first_id;
  rw_slot_t              second_id;
  logic                  first_vld;
  logic                  second_vld;

  always_comb begin
    search = '0;
    for (int p = 0; p < POS_N; p++) begin
      if ((p % (1 << BANK_W)) < BANKS) begin
        search[p] = free_map_r[pos_slot(pos_t'(p))];
      end
    end
    for (int p = 0; p < POS_N; p++) begin
      search_rev[p] = search[POS_N-1-p];
    end
  end

  rw_prio_enc #(
    .W(POS_N)
  ) u_first (
    .i_vec(search),
    .o_vld(first_vld),
    .o_idx(first_pos)
  );

  rw_prio_enc #(
    .W(POS_N)
  ) u_last (
    .i_vec(search_rev),
    .o_vld(last_vld),
    .o_idx(last_rev)
  );

  assign last_pos   = pos_t'(POS_N - 1) - last_rev;
  assign first_id   = pos_slot(first_pos);
  assign second_id  = pos_slot(last_pos);
  assign second_vld = last_vld && (last_pos != first_pos);

  always_comb begin
    first_map             = '0;
    second_map            = '0;
    first_map[first_id]   = first_vld;
    second_map[second_id] = second_vld;
  end

  // ---------------------------------------------------------------------------
  // Allocation and refill
  // ---------------------------------------------------------------------------

  logic     [1:0] take;
  logic     [1:0] keep_vld;
  rw_slot_t       keep_id;
  logic           fill_first;
  logic           fill_second;

  assign take = !i_alloc_vld ? 2'd0 : i_alloc_two ? 2'd2 : 2'd1;

  // Prefetched slots left after this cycle's allocation, moved to the front
  always_comb begin
    keep_vld = '0;
    keep_id  = pre_id_r[0];
    case (take)
      2'd0: begin
        keep_vld = pre_vld_r;
      end
      2'd1: begin
        keep_vld = {1'b0, pre_vld_r[1]};
        keep_id  = pre_id_r[1];
      end
      default: begin
        keep_vld = '0;
      end
    endcase
  end

  always_comb begin
    pre_vld_nxt = keep_vld;
    pre_id_nxt  = {pre_id_r[1], keep_id};
    fill_first  = 1'b0;
    fill_second = 1'b0;
    if (!keep_vld[0]) begin
      pre_vld_nxt = {second_vld, first_vld};
      pre_id_nxt  = {second_id, first_id};
      fill_first  = first_vld;
      fill_second = second_vld;
    end else if (!keep_vld[1]) begin
      pre_vld_nxt[1] = first_vld;
      pre_id_nxt[1]  = first_id;
      fill_first     = first_vld;
    end
  end

  // ---------------------------------------------------------------------------
  // Frees
  // ---------------------------------------------------------------------------

  // The class of a freed slot is read through the same one-hot decode of the
  // registered free that updates the free map, as one AND-OR level over the
  // class flops rather than a multiplexer tree per free port
  rw_kind_e [N_SLOT-1:0]             cls_r;
  logic     [N_FREE-1:0]             free_vld_r;
  rw_slot_t [N_FREE-1:0]             free_id_r;
  logic     [N_FREE-1:0][N_SLOT-1:0] free_hot;
  rw_kind_e [N_FREE-1:0]             free_cls;
  logic     [N_SLOT-1:0]             freed_map;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_vld_r <= '0;
    end else begin
      free_vld_r <= i_free_vld;
    end
  end

  always_ff @(posedge i_clk) begin
    free_id_r <= i_free_id;
  end

  always_comb begin
    freed_map = '0;
    for (int f = 0; f < N_FREE; f++) begin
      free_hot[f] = '0;
      free_hot[f][free_id_r[f]] = free_vld_r[f];
      freed_map |= free_hot[f];
    end
  end

  always_comb begin
    for (int f = 0; f < N_FREE; f++) begin
      logic [1:0] cls_bits;
      cls_bits = '0;
      for (int s = 0; s < N_SLOT; s++) begin
        cls_bits |= {2{free_hot[f][s]}} & cls_r[s];
      end
      free_cls[f] = rw_kind_e'(cls_bits);
    end
  end

  assign free_map_nxt = (free_map_r & ~({N_SLOT{fill_first}} & first_map)
                                    & ~({N_SLOT{fill_second}} & second_map)) | freed_map;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_map_r <= '1;
      pre_vld_r  <= '0;
      pre_id_r   <= '0;
    end else begin
      free_map_r <= free_map_nxt;
      pre_vld_r  <= pre_vld_nxt;
      pre_id_r   <= pre_id_nxt;
    end
  end

  assign o_free_id = pre_id_r;

  // ---------------------------------------------------------------------------
  // Class of every slot and counts
  // ---------------------------------------------------------------------------

  cnt_t [N_CLS-1:0] cls_used_r;
  cnt_t             used_r;

  always_ff @(posedge i_clk) begin
    if (i_alloc_vld) begin
      cls_r[pre_id_r[0]] <= i_alloc_cls;
      if (i_alloc_two) begin
        cls_r[pre_id_r[1]] <= i_alloc_cls;
      end
    end
  end

  // Counts after the frees, plus one and two, so that the allocation only
  // picks one of three values
  cnt_t [N_CLS-1:0]      cls_base;
  cnt_t [N_CLS-1:0][2:0] cls_step;
  cnt_t                  used_base;
  cnt_t [      2:0]      used_step;
  cnt_t [N_CLS-1:0]      cls_used_nxt;
  cnt_t                  used_nxt;

  // Frees are counted by class first, so each count takes one subtraction
  localparam int FREED_W = $clog2(N_FREE + 1);

  typedef logic [FREED_W-1:0] freed_t;

  freed_t [N_CLS-1:0] cls_freed;
  freed_t             all_freed;

  always_comb begin
    cls_freed = '0;
    all_freed = '0;
    for (int f = 0; f < N_FREE; f++) begin
      for (int c = 0; c < N_CLS; c++) begin
        cls_freed[c] += freed_t'(free_vld_r[f] && (free_cls[f] == rw_kind_e'(c)));
      end
      all_freed += freed_t'(free_vld_r[f]);
    end
    for (int c = 0; c < N_CLS; c++) begin
      cls_base[c] = cls_used_r[c] - cnt_t'(cls_freed[c]);
    end
    used_base = used_r - cnt_t'(all_freed);
    for (int n = 0; n < 3; n++) begin
      for (int c = 0; c < N_CLS; c++) begin
        cls_step[c][n] = cls_base[c] + cnt_t'(n);
      end
      used_step[n] = used_base + cnt_t'(n);
    end
  end

  always_comb begin
    for (int c = 0; c < N_CLS; c++) begin
      cls_used_nxt[c] = cls_step[c][(i_alloc_cls==rw_kind_e'(c))?take : 2'd0];
    end
    used_nxt = used_step[take];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cls_used_r <= '0;
      used_r     <= '0;
    end else begin
      cls_used_r <= cls_used_nxt;
      used_r     <= used_nxt;
    end
  end

  assign o_used = used_r;

  // ---------------------------------------------------------------------------
  // Availability
  // ---------------------------------------------------------------------------

  // A class may take m slots while its own use, plus what every other class
  // holds or is still owed up to its minimum, stays within N_SLOT - m. The
  // flags are registered for the next cycle and cover every allocation of
  // this cycle. Frees of this cycle are left out and count one cycle later,
  // which only makes the flags conservative.
  localparam int GROW_MAX = 2;
  localparam int FIT_MAX = 2 + GROW_MAX;

  cnt_t [N_CLS-1:0]            reserve;
  sum_t [N_CLS-1:0]            claim;
  logic [N_CLS-1:0][FIT_MAX:0] fits;
  logic [N_CLS-1:0]            at_min;
  logic [N_CLS-1:0]            one_short;

  always_comb begin
    for (int c = 0; c < N_CLS; c++) begin
      at_min[c]    = cls_used_r[c] >= cnt_t'(class_min(c));
      one_short[c] = cls_used_r[c] == cnt_t'(class_min(c) - 1);
      reserve[c]   = at_min[c] ? cls_used_r[c] : cnt_t'(class_min(c));
    end
    for (int c = 0; c < N_CLS; c++) begin
      claim[c] = sum_t'(cls_used_r[c]);
      for (int d = 0; d < N_CLS; d++) begin
        if (d != c) begin
          claim[c] = claim[c] + sum_t'(reserve[d]);
        end
      end
      fits[c][0] = 1'b1;
      for (int m = 1; m <= FIT_MAX; m++) begin
        fits[c][m] = claim[c] <= sum_t'(N_SLOT - m);
      end
    end
  end

  // Flags for every allocation this cycle can make, by class and take. The
  // allocating class grows its claim by the take, every other class by the
  // part of the take past the allocating class's minimum. The allocation
  // itself then only drives a mux.
  logic [      2:0][1:0]            pre_after;
  logic [N_CLS-1:0][2:0][N_CLS-1:0] avail1_if;
  logic [N_CLS-1:0][2:0][N_CLS-1:0] avail2_if;
  logic [N_CLS-1:0]                 avail1_nxt;
  logic [N_CLS-1:0]                 avail2_nxt;
  logic [N_CLS-1:0]                 avail1_r;
  logic [N_CLS-1:0]                 avail2_r;

  always_comb begin
    for (int n = 0; n <= GROW_MAX; n++) begin
      logic [1:0] kept;
      kept = (n == 0) ? pre_vld_r : (n == 1) ? {1'b0, pre_vld_r[1]} : 2'b00;
      if (!kept[0]) begin
        pre_after[n] = {second_vld, first_vld};
      end else if (!kept[1]) begin
        pre_after[n] = {first_vld, 1'b1};
      end else begin
        pre_after[n] = kept;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < N_CLS; k++) begin
      for (int n = 0; n <= GROW_MAX; n++) begin
        int over;
        if (at_min[k]) begin
          over = n;
        end else if (one_short[k] && (n == 2)) begin
          over = 1;
        end else begin
          over = 0;
        end
        for (int c = 0; c < N_CLS; c++) begin
          int grow;
          grow               = (c == k) ? n : over;
          avail1_if[k][n][c] = pre_after[n][0] && fits[c][1+grow];
          avail2_if[k][n][c] = pre_after[n][1] && fits[c][2+grow];
        end
      end
    end
  end

  always_comb begin
    avail1_nxt = avail1_if[0][0];
    avail2_nxt = avail2_if[0][0];
    if (i_alloc_vld) begin
      avail1_nxt = avail1_if[i_alloc_cls][i_alloc_two?2 : 1];
      avail2_nxt = avail2_if[i_alloc_cls][i_alloc_two?2 : 1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avail1_r <= '0;
      avail2_r <= '0;
    end else begin
      avail1_r <= avail1_nxt;
      avail2_r <= avail2_nxt;
    end
  end

  assign o_avail1 = avail1_r;
  assign o_avail2 = avail2_r;

  assign o_alloc_map = ~free_map_r &
                       ~({N_SLOT{pre_vld_r[0]}} & (N_SLOT'(1) << pre_id_r[0])) &
                       ~({N_SLOT{pre_vld_r[1]}} & (N_SLOT'(1) << pre_id_r[1]));

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  if ((N_SLOT % BANKS != 0) || (ROWS != (1 << ROW_W))) begin : g_bad_banks
    $error("rw_dbuf_alloc: N_SLOT must be BANKS banks of a power-of-two depth");
  end

  // No allocation without availability
  a_alloc_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_alloc_vld || (i_alloc_two ? o_avail2[i_alloc_cls] : o_avail1[i_alloc_cls])))
  else $error("rw_dbuf_alloc: allocation of class %0d without availability", i_alloc_cls);

  // The registered flags never promise more than the counts allow
  sum_t [N_CLS-1:0] check_owed;
  sum_t             check_owed_all;
  sum_t             check_left;

  always_comb begin
    check_owed_all = '0;
    for (int c = 0; c < N_CLS; c++) begin
      check_owed[c] = (cls_used_r[c] < cnt_t'(class_min(c))) ?
          sum_t'(class_min(c)) - sum_t'(cls_used_r[c]) : '0;
      check_owed_all = check_owed_all + check_owed[c];
    end
    check_left = sum_t'(N_SLOT) - sum_t'(used_r);
  end

  for (genvar c = 0; c < N_CLS; c++) begin : g_avail_chk
    a_avail1_safe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!avail1_r[c] || (pre_vld_r[0] &&
       (check_left >= check_owed_all - check_owed[c] + sum_t'(1)))))
    else $error("rw_dbuf_alloc: class %0d offered one slot it may not take", c);

    a_avail2_safe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!avail2_r[c] || (pre_vld_r[1] &&
       (check_left >= check_owed_all - check_owed[c] + sum_t'(2)))))
    else $error("rw_dbuf_alloc: class %0d offered two slots it may not take", c);
  end

  // No double free, of a slot already free or twice in one cycle
  for (genvar f = 0; f < N_FREE; f++) begin : g_free_chk
    a_free_alloc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_free_vld[f] || o_alloc_map[i_free_id[f]]))
    else $error("rw_dbuf_alloc: free of slot %0d, which is not allocated", i_free_id[f]);

    a_free_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_free_vld[f] || !freed_map[i_free_id[f]]))
    else $error("rw_dbuf_alloc: slot %0d freed twice", i_free_id[f]);

    for (genvar g = f + 1; g < N_FREE; g++) begin : g_pair
      a_free_twice :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!i_free_vld[f] || !i_free_vld[g] || (i_free_id[f] != i_free_id[g])))
      else $error("rw_dbuf_alloc: slot %0d freed twice in one cycle", i_free_id[f]);
    end
  end

  // Never more slots in use than exist
  a_used_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (used_r <= cnt_t'(N_SLOT)))
  else $error("rw_dbuf_alloc: %0d slots in use", used_r);

  // The prefetched slots are distinct and out of the free map
  a_pre_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!pre_vld_r[0] || !pre_vld_r[1] || (pre_id_r[0] != pre_id_r[1])))
  else $error("rw_dbuf_alloc: one slot prefetched twice");

  a_pre_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pre_vld_r[0] || !pre_vld_r[1]))
  else $error("rw_dbuf_alloc: second prefetched slot without a first");

endmodule
