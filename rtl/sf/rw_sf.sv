// =============================================================================
// rw_sf.sv
// Peer snoop filter, banked ways with victim choice
// =============================================================================

module rw_sf
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lookup, result in the following cycle
    input  logic      i_rd_vld,
    input  rw_addr_t  i_rd_addr,
    output logic      o_rd_rdy,
    output logic      o_hit,
    output rw_way_t   o_hit_way,
    output rw_sfway_t o_hit_ent,
    output logic      o_alloc_ok,
    output rw_way_t   o_alloc_way,
    output logic      o_alloc_vic,
    output rw_sfway_t o_alloc_ent,

    // Way write
    input logic      i_wr_vld,
    input rw_set_t   i_wr_set,
    input rw_way_t   i_wr_way,
    input rw_sfway_t i_wr_ent,

    // Reset sweep in progress
    output logic o_init_busy
);

  // ---------------------------------------------------------------------------
  // Organization
  // ---------------------------------------------------------------------------

  // Sets are interleaved over two banks by the parity of the set index. Every
  // way of a bank is its own RAM, so a way write touches one RAM and never
  // needs a read.
  localparam int BANKS = 2;
  localparam int BANK_W = $clog2(BANKS);
  localparam int ROWS = SF_SETS / BANKS;
  localparam int ROW_W = SF_SET_W - BANK_W;
  localparam int ENT_W = $bits(rw_sfway_t);
  localparam int WB_DEPTH = 8;

  typedef logic [BANK_W-1:0] bank_t;

  // Bank of a set, the parity of its bits. Homes interleave lines by their
  // low address bits, so the low set bit alone would put every local line of
  // a bridge in one bank.
  function automatic logic [BANK_W-1:0] set_bank(rw_set_t set);
    set_bank = ^set;
  endfunction

  typedef logic [ROW_W-1:0] row_t;

  // ---------------------------------------------------------------------------
  // Reset sweep
  // ---------------------------------------------------------------------------

  logic init_busy_r;
  row_t init_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_row_r  <= '0;
    end else if (init_busy_r) begin
      init_row_r <= init_row_r + 1'b1;
      if (init_row_r == row_t'(ROWS - 1)) begin
        init_busy_r <= 1'b0;
      end
    end
  end

  assign o_init_busy = init_busy_r;

  // ---------------------------------------------------------------------------
  // Lookup request
  // ---------------------------------------------------------------------------

  logic    wb_full;
  logic    rd_acc;
  rw_set_t rd_set;
  bank_t   rd_bank;
  row_t    rd_row;

  assign o_rd_rdy = !init_busy_r && !wb_full;
  assign rd_acc   = i_rd_vld && o_rd_rdy;
  assign rd_set   = addr_set(i_rd_addr);
  assign rd_bank  = set_bank(rd_set);
  assign rd_row   = rd_set[SF_SET_W-1:BANK_W];

  // ---------------------------------------------------------------------------
  // Write buffer
  // ---------------------------------------------------------------------------

  logic      [SF_WAYS-1:0]            fwd_vld;
  rw_sfway_t [SF_WAYS-1:0]            buf_ways;
  logic      [  BANKS-1:0]            drain_vld;
  rw_way_t   [  BANKS-1:0]            drain_way;
  logic      [  BANKS-1:0][ROW_W-1:0] drain_row;
  rw_sfway_t [  BANKS-1:0]            drain_ent;

  rw_sf_wbuf #(
      .BANKS(BANKS),
      .DEPTH(WB_DEPTH)
  ) u_wbuf (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_vld   (i_wr_vld),
      .i_wr_set   (i_wr_set),
      .i_wr_way   (i_wr_way),
      .i_wr_ent   (i_wr_ent),
      .i_rd_vld   (rd_acc),
      .i_rd_set   (rd_set),
      .o_fwd_vld  (fwd_vld),
      .o_res_ent  (buf_ways),
      .i_hold     (init_busy_r),
      .o_drain_vld(drain_vld),
      .o_drain_way(drain_way),
      .o_drain_row(drain_row),
      .o_drain_ent(drain_ent),
      .o_full     (wb_full)
  );

  // ---------------------------------------------------------------------------
  // Way RAMs
  // ---------------------------------------------------------------------------

  rw_sfway_t [BANKS-1:0][SF_WAYS-1:0] ram_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic      rd_here;
    row_t      ram_row;
    rw_sfway_t ram_wdata;

    assign rd_here = rd_acc && (rd_bank == bank_t'(b));

    // The sweep owns the RAMs, then a read, then the drain
    always_comb begin
      ram_row   = drain_row[b];
      ram_wdata = drain_ent[b];
      if (init_busy_r) begin
        ram_row   = init_row_r;
        ram_wdata = '0;
      end else if (rd_here) begin
        ram_row = rd_row;
      end
    end

    for (genvar w = 0; w < SF_WAYS; w++) begin : g_way
      logic drain_here;

      assign drain_here = drain_vld[b] && (drain_way[b] == rw_way_t'(w));

      rw_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(ENT_W),
          .STORE(rw_ram_pkg::STORE_MACRO)
      ) u_ram (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (init_busy_r || rd_here || drain_here),
          .i_we   (init_busy_r || drain_here),
          .i_addr (ram_row),
          .i_wdata(ram_wdata),
          .o_rdata(ram_rdata[b][w])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Result stage
  // ---------------------------------------------------------------------------

  logic                             res_vld_r;
  logic    [BANKS-1:0][SF_WAYS-1:0] res_ram_r;
  rw_tag_t                          res_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_vld_r <= 1'b0;
    end else begin
      res_vld_r <= rd_acc;
    end
  end

  // Every way keeps its own flop for each RAM it may take, because a single
  // bank flop needed a buffer tree to reach the selects of every way
  always_ff @(posedge i_clk) begin
    if (rd_acc) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int w = 0; w < SF_WAYS; w++) begin
          res_ram_r[b][w] <= (rd_bank == bank_t'(b)) && !fwd_vld[w];
        end
      end
      res_tag_r <= addr_tag(i_rd_addr);
    end
  end

  // Set as it stands after every earlier write
  rw_sfway_t [SF_WAYS-1:0] ways;
  logic      [SF_WAYS-1:0] match;
  logic      [SF_WAYS-1:0] way_free;
  logic      [SF_WAYS-1:0] way_vic;

  always_comb begin
    for (int w = 0; w < SF_WAYS; w++) begin
      ways[w] = buf_ways[w];
      for (int b = 0; b < BANKS; b++) begin
        ways[w] |= res_ram_r[b][w] ? ram_rdata[b][w] : '0;
      end
      match[w]    = (ways[w].tag == res_tag_r) &&
                    ((ways[w].st != FST_I) || ways[w].pin || ways[w].pend);
      way_free[w] = (ways[w].st == FST_I) && !ways[w].pin && !ways[w].pend;
      way_vic[w] = (ways[w].st != FST_I) && !ways[w].pin && !ways[w].pend;
    end
  end

  // ---------------------------------------------------------------------------
  // Hit
  // ---------------------------------------------------------------------------

  function automatic rw_way_t first_way(logic [SF_WAYS-1:0] vec);
    first_way = '0;
    for (int w = SF_WAYS - 1; w >= 0; w--) begin
      if (vec[w]) begin
        first_way = rw_way_t'(w);
      end
    end
  endfunction

  // At most one way matches, so the entry is an AND-OR of the ways rather
  // than a mux behind the priority encode. It is zero on a miss.
  always_comb begin
    o_hit_ent = '0;
    for (int w = 0; w < SF_WAYS; w++) begin
      o_hit_ent |= match[w] ? ways[w] : '0;
    end
  end

  assign o_hit     = res_vld_r && (match != '0);
  assign o_hit_way = first_way(match);

  // ---------------------------------------------------------------------------
  // Allocation and victim
  // ---------------------------------------------------------------------------

  rw_way_t               vic_ptr_r;
  logic    [SF_WAYS-1:0] vic_rot;
  logic    [SF_WAYS-1:0] vic_rot_hot;
  logic    [SF_WAYS-1:0] vic_hot;
  logic    [SF_WAYS-1:0] alloc_hot;
  rw_way_t               vic_way;
  logic                  free_any;
  logic                  vic_any;

  // Victim search starts at the rotating pointer
  always_comb begin
    for (int w = 0; w < SF_WAYS; w++) begin
      vic_rot[w] = way_vic[rw_way_t'(w)+vic_ptr_r];
    end
  end

  assign vic_way = vic_ptr_r + first_way(vic_rot);
  assign free_any = (way_free != '0);
  assign vic_any = (way_vic != '0);

  assign o_alloc_ok = res_vld_r && (free_any || vic_any);
  assign o_alloc_vic = res_vld_r && !free_any && vic_any;
  assign o_alloc_way = free_any ? first_way(way_free) : vic_way;

  // The entry is selected one-hot, in parallel with the way encode. Without
  // a victim the choice is the pointer's way, which is the encoded way then.
  assign vic_rot_hot = vic_any ? (vic_rot & (~vic_rot + 1'b1)) : SF_WAYS'(1);
  assign alloc_hot   = free_any ? (way_free & (~way_free + 1'b1)) : vic_hot;

  always_comb begin
    for (int w = 0; w < SF_WAYS; w++) begin
      vic_hot[w] = vic_rot_hot[rw_way_t'(w)-vic_ptr_r];
    end
  end

  always_comb begin
    o_alloc_ent = '0;
    for (int w = 0; w < SF_WAYS; w++) begin
      o_alloc_ent |= alloc_hot[w] ? ways[w] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vic_ptr_r <= '0;
    end else if (o_alloc_vic) begin
      vic_ptr_r <= vic_way + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // A line sits in one way of its set
  a_hit_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!res_vld_r || ((match & (match - 1'b1)) == '0)))
  else $error("rw_sf: line in more than one way");

  // The sweep owns every RAM, so no write may arrive during it
  a_no_wr_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!init_busy_r || !i_wr_vld))
  else $error("rw_sf: way write during the reset sweep");

  // The sweep runs once after reset and lasts one pass over the rows
  a_sweep_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!init_busy_r || $past(init_busy_r)))
  else $error("rw_sf: reset sweep restarted");

  a_sweep_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (init_busy_r || !$past(
      init_busy_r
  ) || ($past(
      init_row_r
  ) == row_t'(ROWS - 1))))
  else $error("rw_sf: reset sweep ended early");

  // No lookup before the sweep ends
  a_rdy_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!init_busy_r || !o_rd_rdy))
  else $error("rw_sf: lookup ready during the reset sweep");

endmodule
