// =============================================================================
// rw_dbuf_alloc_prop.sv
// Slot ownership and class reserve checks
// =============================================================================

module rw_dbuf_alloc_prop
  import rw_cfg_pkg::*;
  import rw_pkg::*;
#(
  parameter int N_FREE = 4
) (
  input logic                                  i_clk,
  input logic                                  i_rst_n,
  input logic     [         3:0]               o_avail1,
  input logic     [         3:0]               o_avail2,
  input rw_slot_t [         1:0]               o_free_id,
  input logic                                  i_alloc_vld,
  input rw_kind_e                              i_alloc_cls,
  input logic                                  i_alloc_two,
  input logic     [  N_FREE-1:0]               i_free_vld,
  input rw_slot_t [  N_FREE-1:0]               i_free_id,
  input logic     [  N_SLOT-1:0]               o_alloc_map,
`ifdef FORMAL
  input logic     [SLOT_IDX_W:0]               o_used,
  // Design state for the induction invariants
  input logic     [  N_SLOT-1:0]               free_map_r,
  input logic     [         1:0]               pre_vld_r,
  input rw_slot_t [         1:0]               pre_id_r,
  input logic     [  N_SLOT-1:0]               freed_map,
  input logic     [  N_FREE-1:0]               free_vld_r,
  input rw_slot_t [  N_FREE-1:0]               free_id_r,
  input rw_kind_e [  N_SLOT-1:0]               cls_r,
  input logic     [         3:0][SLOT_IDX_W:0] cls_used_r,
  input logic     [SLOT_IDX_W:0]               used_r
`else
  input logic     [SLOT_IDX_W:0]               o_used
`endif
);

  localparam int N_CLS = 4;
  localparam int CNT_W = SLOT_IDX_W + 3;

  typedef logic [CNT_W-1:0] cnt_t;

  function automatic int class_min(int cls);
    case (cls)
      0:       class_min = SLOT_MIN_OUT;
      1:       class_min = SLOT_MIN_IN;
      2:       class_min = SLOT_MIN_SNPOUT;
      default: class_min = SLOT_MIN_SNPIN;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Slot owners
  // ---------------------------------------------------------------------------

  // A slot is held from its allocation to its free, and pending for the one
  // cycle the design takes to apply the free
  logic     [N_SLOT-1:0] held_r;
  logic     [N_SLOT-1:0] pend_r;
  rw_kind_e [N_SLOT-1:0] owner_r;
  logic     [N_SLOT-1:0] taken;
  logic     [N_SLOT-1:0] freed;
  logic     [N_SLOT-1:0] busy;

  always_comb begin
    taken = '0;
    freed = '0;
    if (i_alloc_vld) begin
      taken[o_free_id[0]] = 1'b1;
      if (i_alloc_two) begin
        taken[o_free_id[1]] = 1'b1;
      end
    end
    for (int f = 0; f < N_FREE; f++) begin
      if (i_free_vld[f]) begin
        freed[i_free_id[f]] = 1'b1;
      end
    end
  end

  assign busy = held_r | pend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      pend_r <= '0;
    end else begin
      held_r <= (held_r & ~freed) | taken;
      pend_r <= freed;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_SLOT; s++) begin
      if (taken[s]) begin
        owner_r[s] <= i_alloc_cls;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counts by class
  // ---------------------------------------------------------------------------

  cnt_t [N_CLS-1:0] cls_busy;
  cnt_t             all_busy;
  cnt_t [N_CLS-1:0] claim;

  always_comb begin
    cls_busy = '0;
    all_busy = '0;
    for (int s = 0; s < N_SLOT; s++) begin
      if (busy[s]) begin
        cls_busy[owner_r[s]] = cls_busy[owner_r[s]] + 1'b1;
        all_busy             = all_busy + 1'b1;
      end
    end
    for (int c = 0; c < N_CLS; c++) begin
      claim[c] = cls_busy[c];
      for (int d = 0; d < N_CLS; d++) begin
        if (d != c) begin
          claim[c] = claim[c] +
              ((int'(cls_busy[d]) > class_min(d)) ? cls_busy[d] : cnt_t'(class_min(d)));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requester rules
  // ---------------------------------------------------------------------------

  m_alloc_avail :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_alloc_vld || (i_alloc_two ? o_avail2[i_alloc_cls] : o_avail1[i_alloc_cls])));

  // Only a held slot is freed, and by one port
  for (genvar f = 0; f < N_FREE; f++) begin : g_free_rule
    m_free_held :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_free_vld[f] || ((int'(i_free_id[f]) < N_SLOT) && held_r[i_free_id[f]])));

    for (genvar g = f + 1; g < N_FREE; g++) begin : g_pair
      m_free_once :
      assume property (@(posedge i_clk) disable iff (!i_rst_n)
        (!i_free_vld[f] || !i_free_vld[g] || (i_free_id[f] != i_free_id[g])));
    end
  end

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------

  a_first_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_alloc_vld || ((int'(o_free_id[0]) < N_SLOT) && !busy[o_free_id[0]])));

  a_second_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_alloc_vld || !i_alloc_two ||
     ((int'(o_free_id[1]) < N_SLOT) && !busy[o_free_id[1]] && (o_free_id[1] != o_free_id[0]))));

  a_alloc_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_alloc_map == busy));

  a_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (CNT_W'(o_used) == all_busy));

  // ---------------------------------------------------------------------------
  // Class reserve
  // ---------------------------------------------------------------------------

  // An offer leaves every other class its minimum
  for (genvar c = 0; c < N_CLS; c++) begin : g_reserve
    a_avail1_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!o_avail1[c] || (int'(claim[c]) + 1 <= N_SLOT)));

    a_avail2_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!o_avail2[c] || (int'(claim[c]) + 2 <= N_SLOT)));
  end

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------

  // These tie the design state to the model so that the proof closes. They
  // name design signals, so they are left out of simulation builds.
`ifdef FORMAL
  logic [N_SLOT-1:0] pre_map;

  always_comb begin
    pre_map = '0;
    for (int k = 0; k < 2; k++) begin
      if (pre_vld_r[k]) begin
        pre_map[pre_id_r[k]] = 1'b1;
      end
    end
  end

  a_inv_pend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pend_r == freed_map));

  a_inv_pend_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((pend_r & held_r) == '0));

  a_inv_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (((free_map_r & pre_map) == '0) && ((busy & pre_map) == '0) && ((free_map_r & busy) == '0)));

  a_inv_pre_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((!pre_vld_r[0] || (int'(pre_id_r[0]) < N_SLOT)) && (!pre_vld_r[1] || (int'(pre_id_r[1]) < N_SLOT))));

  a_inv_cls_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((CNT_W'(cls_used_r[0]) == cls_busy[0]) && (CNT_W'(cls_used_r[1]) == cls_busy[1]) &&
     (CNT_W'(cls_used_r[2]) == cls_busy[2]) && (CNT_W'(cls_used_r[3]) == cls_busy[3]) &&
     (CNT_W'(used_r) == all_busy)));

  for (genvar s = 0; s < N_SLOT; s++) begin : g_inv_slot
    a_inv_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (!busy[s] || (cls_r[s] == owner_r[s])));
  end

  for (genvar f = 0; f < N_FREE; f++) begin : g_inv_free
    a_inv_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!free_vld_r[f] || (int'(free_id_r[f]) < N_SLOT)));

    for (genvar g = f + 1; g < N_FREE; g++) begin : g_pair
      a_inv_free_once :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!free_vld_r[f] || !free_vld_r[g] || (free_id_r[f] != free_id_r[g])));
    end
  end

  rw_fv_reset u_reset (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n)
  );
`endif

endmodule
