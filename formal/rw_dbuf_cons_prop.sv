// =============================================================================
// rw_dbuf_cons_prop.sv
// Slot offers withheld from no class with room
// =============================================================================

module rw_dbuf_cons_prop
  import rw_cfg_pkg::*;
  import rw_pkg::*;
#(
  parameter int N_FREE = 4
) (
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic     [       3:0] o_avail1,
  input logic     [       3:0] o_avail2,
  input logic                  i_alloc_vld,
  input rw_kind_e              i_alloc_cls,
  input logic                  i_alloc_two,
  input rw_slot_t [       1:0] o_free_id,
  input logic     [N_FREE-1:0] i_free_vld,
  input rw_slot_t [N_FREE-1:0] i_free_id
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

  // The unit applies a free one cycle after the free port, and its offers
  // come from flops, so a slot is offered again from the second cycle after
  // its free
  logic     [N_SLOT-1:0] held_r;
  logic     [N_SLOT-1:0] pend_r;
  logic     [N_SLOT-1:0] pend_last_r;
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

  assign busy = held_r | pend_r | pend_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r      <= '0;
      pend_r      <= '0;
      pend_last_r <= '0;
      owner_r     <= '0;
    end else begin
      held_r      <= (held_r & ~freed) | taken;
      pend_r      <= freed;
      pend_last_r <= pend_r;
      for (int s = 0; s < N_SLOT; s++) begin
        if (taken[s]) begin
          owner_r[s] <= i_alloc_cls;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Room by class
  // ---------------------------------------------------------------------------

  // Slots a class could take while every other class keeps its minimum
  cnt_t [N_CLS-1:0] cls_busy;
  cnt_t [N_CLS-1:0] claim;

  always_comb begin
    cls_busy = '0;
    for (int s = 0; s < N_SLOT; s++) begin
      if (busy[s]) begin
        cls_busy[owner_r[s]] = cls_busy[owner_r[s]] + 1'b1;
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

  m_cons_alloc_avail :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_alloc_vld || (i_alloc_two ? o_avail2[i_alloc_cls] : o_avail1[i_alloc_cls])));

  for (genvar f = 0; f < N_FREE; f++) begin : g_free_rule
    m_cons_free_held :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_free_vld[f] || ((int'(i_free_id[f]) < N_SLOT) && held_r[i_free_id[f]])));

    for (genvar g = f + 1; g < N_FREE; g++) begin : g_pair
      m_cons_free_once :
      assume property (@(posedge i_clk) disable iff (!i_rst_n)
        (!i_free_vld[f] || !i_free_vld[g] || (i_free_id[f] != i_free_id[g])));
    end
  end

  // ---------------------------------------------------------------------------
  // No slot withheld
  // ---------------------------------------------------------------------------

  // The offers are loaded after reset, so the check starts in the third
  // cycle
  logic [1:0] since_reset_r;
  logic       started;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= '0;
    end else if (!started) begin
      since_reset_r <= since_reset_r + 1'b1;
    end
  end

  assign started = since_reset_r == 2'd2;

  for (genvar c = 0; c < N_CLS; c++) begin : g_room
    a_cons_avail1 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!started || (int'(claim[c]) + 1 > N_SLOT) || o_avail1[c]));

    a_cons_avail2 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!started || (int'(claim[c]) + 2 > N_SLOT) || o_avail2[c]));
  end

`ifdef FORMAL
  rw_fv_reset u_reset (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n)
  );
`endif

endmodule
