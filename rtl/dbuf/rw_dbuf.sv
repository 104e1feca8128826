// =============================================================================
// rw_dbuf.sv
// Data buffer, beat-wide banks in single-port RAM
// =============================================================================

module rw_dbuf
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Slot allocation by class
  output logic     [3:0] o_avail1,
  output logic     [3:0] o_avail2,
  output rw_slot_t [1:0] o_free_id,
  input  logic           i_alloc_vld,
  input  rw_kind_e       i_alloc_cls,
  input  logic           i_alloc_two,
  input  logic     [1:0] i_efree_vld,
  input  rw_slot_t [1:0] i_efree_id,

  // Fabric ingress write, never refused
  input logic     i_fw_vld,
  input rw_slot_t i_fw_slot,
  input logic     i_fw_beat,
  input rw_beat_t i_fw_data,

  // Link receive write, never refused
  input logic     i_lw_vld,
  input rw_slot_t i_lw_slot,
  input logic     i_lw_beat,
  input rw_beat_t i_lw_data,

  // Fabric egress line read
  input  logic     i_fr_vld,
  input  rw_slot_t i_fr_slot,
  input  logic     i_fr_free,
  output logic     o_fr_gnt,
  output logic     o_fr_dvld,
  output logic     o_fr_beat,
  output rw_beat_t o_fr_data,

  // Link transmit beat read, data in the cycle after the grant
  input  logic     i_lr_vld,
  input  rw_slot_t i_lr_slot,
  input  logic     i_lr_beat,
  output logic     o_lr_gnt,
  output rw_beat_t o_lr_data,
  input  logic     i_lr_free_vld,
  input  rw_slot_t i_lr_free_id,

  // Occupancy
  output logic [SLOT_IDX_W:0] o_used
);

  // ---------------------------------------------------------------------------
  // Organization
  // ---------------------------------------------------------------------------

  // Three banks of consecutive slots, each with a beat 0 and a beat 1 RAM.
  // RAM index is {bank, beat}.
  localparam int BANKS = 3;
  localparam int BANK_W = $clog2(BANKS);
  localparam int ROWS = N_SLOT / BANKS;
  localparam int ROW_W = SLOT_IDX_W - BANK_W;
  localparam int N_RAM = 2 * BANKS;
  localparam int RAM_W = BANK_W + 1;
  localparam int N_RD = 2;
  localparam int RD_FAB = 0;
  localparam int RD_LNK = 1;
  localparam int RAM_ADDR_W = $clog2(ROWS);

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [RAM_W-1:0] ram_t;

  function automatic ram_t ram_of(rw_slot_t slot, logic beat);
    ram_of = {BANK_W'(slot >> ROW_W), beat};
  endfunction

  function automatic row_t row_of(rw_slot_t slot);
    row_of = row_t'(slot & rw_slot_t'((1 << ROW_W) - 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Slot allocation
  // ---------------------------------------------------------------------------

  logic                  fr_free_vld;
  rw_slot_t              fr_free_id;
  logic     [N_SLOT-1:0] alloc_map;

  rw_dbuf_alloc #(
    .BANKS (BANKS),
    .N_FREE(4)
  ) u_alloc (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .o_avail1   (o_avail1),
    .o_avail2   (o_avail2),
    .o_free_id  (o_free_id),
    .i_alloc_vld(i_alloc_vld),
    .i_alloc_cls(i_alloc_cls),
    .i_alloc_two(i_alloc_two),
    .i_free_vld ({i_lr_free_vld, fr_free_vld, i_efree_vld}),
    .i_free_id  ({i_lr_free_id, fr_free_id, i_efree_id}),
    .o_alloc_map(alloc_map),
    .o_used     (o_used)
  );

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------

  // A read asks for one beat. No beat has a valid bit, because every read is
  // issued well after its beat's write (fixed write timing).
  logic                lw_go;
  logic                st_go;
  logic                fw_go;
  logic                st_vld_r;
  rw_slot_t            st_slot_r;
  logic                st_beat_r;
  rw_beat_t            st_data_r;

  logic     [N_RD-1:0] rd_ask;
  rw_slot_t [N_RD-1:0] rd_slot;
  logic     [N_RD-1:0] rd_beat;
  ram_t     [N_RD-1:0] rd_ram;
  logic     [N_RD-1:0] rd_gnt;
  logic     [N_RD-1:0] rd_late_r;
  logic                rd_turn_r;
  logic                rd_clash;

  always_comb begin
    for (int p = 0; p < N_RD; p++) begin
      rd_ram[p] = ram_of(rd_slot[p], rd_beat[p]);
    end
  end

  // A read refused in this cycle is served ahead of a fresh fabric write next
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_late_r <= '0;
    end else begin
      rd_late_r <= rd_ask & ~rd_gnt;
    end
  end

  // ---------------------------------------------------------------------------
  // Port grants
  // ---------------------------------------------------------------------------

  // Order on a RAM: link write, staged fabric write, a late read that can push
  // the fabric write into the staging register, fabric write, reads in turn.
  // The beat 0 RAMs share one write bus and the beat 1 RAMs another, so a
  // fabric beat also gives way to a link beat of its beat number in another
  // bank. Both write ports alternate beat 0 and beat 1, so the staged beat
  // never meets the link beat that displaced it again in the next cycle.
  ram_t            lw_ram;
  ram_t            st_ram;
  ram_t            fw_ram;
  logic            st_room;
  logic            fw_stage;
  logic [N_RD-1:0] rd_late;
  logic            late_on_fw;
  logic [N_RD-1:0] rd_open;
  logic            rd_same;
  logic [N_RD-1:0] rd_win;

  assign lw_ram  = ram_of(i_lw_slot, i_lw_beat);
  assign st_ram  = ram_of(st_slot_r, st_beat_r);
  assign fw_ram  = ram_of(i_fw_slot, i_fw_beat);

  assign lw_go   = i_lw_vld;
  assign st_go   = st_vld_r && !(i_lw_vld && (i_lw_beat == st_beat_r));
  assign st_room = !st_vld_r || st_go;

  assign rd_late = rd_ask & rd_late_r;
  always_comb begin
    late_on_fw = 1'b0;
    for (int p = 0; p < N_RD; p++) begin
      late_on_fw |= rd_late[p] && (rd_ram[p] == fw_ram);
    end
  end

  // A fresh fabric beat also moves into the staging register while the
  // staged beat is written, so at most one fabric beat is written a cycle
  assign fw_go = i_fw_vld && !st_go && !(i_lw_vld && (i_lw_beat == i_fw_beat)) &&
                 !(st_room && late_on_fw);
  assign fw_stage = i_fw_vld && !fw_go;

  // Two reads of one RAM take turns unless exactly one of them is late
  assign rd_same = rd_ask[RD_FAB] && rd_ask[RD_LNK] && (rd_ram[RD_FAB] == rd_ram[RD_LNK]);

  always_comb begin
    for (int p = 0; p < N_RD; p++) begin
      rd_open[p] = !(i_lw_vld && (lw_ram == rd_ram[p])) &&
                   !(st_vld_r && (st_ram == rd_ram[p])) &&
                   !(fw_go && (fw_ram == rd_ram[p]));
    end
    rd_win[RD_FAB] = !rd_same || (rd_late == 2'b01) || ((rd_late != 2'b10) && !rd_turn_r);
    rd_win[RD_LNK] = !rd_same || (rd_late == 2'b10) || ((rd_late != 2'b01) && rd_turn_r);
    rd_gnt         = rd_ask & rd_open & rd_win;
    rd_clash       = rd_same && rd_open[RD_FAB] && ((rd_late == 2'b00) || (rd_late == 2'b11));
  end

  // RAM enables from the grants
  logic [N_RAM-1:0]           ram_lw;
  logic [N_RAM-1:0]           ram_st;
  logic [N_RAM-1:0]           ram_fw;
  logic [N_RAM-1:0][N_RD-1:0] ram_rd;

  always_comb begin
    for (int r = 0; r < N_RAM; r++) begin
      ram_lw[r] = lw_go && (lw_ram == ram_t'(r));
      ram_st[r] = st_go && (st_ram == ram_t'(r));
      ram_fw[r] = fw_go && (fw_ram == ram_t'(r));
      for (int p = 0; p < N_RD; p++) begin
        ram_rd[r][p] = rd_gnt[p] && (rd_ram[p] == ram_t'(r));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_turn_r <= 1'b0;
    end else if (rd_clash) begin
      rd_turn_r <= !rd_turn_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Fabric staging register
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_vld_r <= 1'b0;
    end else begin
      st_vld_r <= fw_stage || (st_vld_r && !st_go);
    end
  end

  // The staged beat is clocked through a gate of its own, so its 256 data
  // flops need no hold multiplexer
  logic st_clk;

  rw_cg u_st_cg (
    .i_clk(i_clk),
    .i_en (fw_stage),
    .o_clk(st_clk)
  );

  always_ff @(posedge st_clk) begin
    st_slot_r <= i_fw_slot;
    st_beat_r <= i_fw_beat;
    st_data_r <= i_fw_data;
  end

  // ---------------------------------------------------------------------------
  // RAMs
  // ---------------------------------------------------------------------------

  logic     [N_RAM-1:0] ram_en;
  logic     [N_RAM-1:0] ram_we;
  row_t     [N_RAM-1:0] ram_row;
  rw_beat_t [N_RAM-1:0] ram_wdata;
  rw_beat_t [N_RAM-1:0] ram_rdata;

  logic     [      1:0] bus_lw;
  logic     [      1:0] bus_st;
  logic     [      1:0] bus_fw;
  rw_beat_t [      1:0] beat_wdata;

  // Write bus of each beat number, from one-hot selects that leave out the
  // late-read terms of the grants. A fresh fabric beat that is staged instead
  // may still drive its bus, which no RAM then writes.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bus_lw[b] = lw_go && (i_lw_beat == 1'(b));
      bus_st[b] = st_go && (st_beat_r == 1'(b));
      bus_fw[b] = i_fw_vld && (i_fw_beat == 1'(b)) && !bus_lw[b] && !bus_st[b];
      beat_wdata[b] = (i_lw_data & {BEAT_W{bus_lw[b]}}) | (st_data_r & {BEAT_W{bus_st[b]}}) |
                      (i_fw_data & {BEAT_W{bus_fw[b]}});
    end
  end

  always_comb begin
    for (int r = 0; r < N_RAM; r++) begin
      ram_en[r]    = ram_lw[r] || ram_st[r] || ram_fw[r] || (ram_rd[r] != '0);
      ram_we[r]    = ram_lw[r] || ram_st[r] || ram_fw[r];
      ram_wdata[r] = beat_wdata[r%2];
      if (ram_lw[r]) begin
        ram_row[r] = row_of(i_lw_slot);
      end else if (ram_st[r]) begin
        ram_row[r] = row_of(st_slot_r);
      end else if (ram_fw[r]) begin
        ram_row[r] = row_of(i_fw_slot);
      end else if (ram_rd[r][RD_LNK]) begin
        ram_row[r] = row_of(rd_slot[RD_LNK]);
      end else begin
        ram_row[r] = row_of(rd_slot[RD_FAB]);
      end
    end
  end

  for (genvar r = 0; r < N_RAM; r++) begin : g_ram
    rw_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(BEAT_W),
      .STORE(rw_ram_pkg::STORE_MACRO)
    ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ram_en[r]),
      .i_we   (ram_we[r]),
      .i_addr (RAM_ADDR_W'(ram_row[r])),
      .i_wdata(ram_wdata[r]),
      .o_rdata(ram_rdata[r])
    );
  end

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------

  rw_dbuf_rd #(
    .N_RAM(N_RAM)
  ) u_fr (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_vld      (i_fr_vld),
    .i_slot     (i_fr_slot),
    .i_free     (i_fr_free),
    .o_line_gnt (o_fr_gnt),
    .o_ask      (rd_ask[RD_FAB]),
    .o_ask_slot (rd_slot[RD_FAB]),
    .o_ask_beat (rd_beat[RD_FAB]),
    .i_gnt      (rd_gnt[RD_FAB]),
    .i_ram      (rd_ram[RD_FAB]),
    .i_ram_rdata(ram_rdata),
    .o_dvld     (o_fr_dvld),
    .o_beat     (o_fr_beat),
    .o_data     (o_fr_data),
    .o_free_vld (fr_free_vld),
    .o_free_id  (fr_free_id)
  );

  assign rd_ask[RD_LNK]  = i_lr_vld;
  assign rd_slot[RD_LNK] = i_lr_slot;
  assign rd_beat[RD_LNK] = i_lr_beat;

  // The returned beat is picked by a one-hot register, loaded in every
  // cycle, so the read data passes one AND-OR level and no hold multiplexer
  logic [N_RAM-1:0] lr_hot_r;

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < N_RAM; r++) begin
      lr_hot_r[r] <= ram_rd[r][RD_LNK];
    end
  end

  always_comb begin
    o_lr_data = '0;
    for (int r = 0; r < N_RAM; r++) begin
      o_lr_data |= ram_rdata[r] & {BEAT_W{lr_hot_r[r]}};
    end
  end

  assign o_lr_gnt = rd_gnt[RD_LNK];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  if ((ROWS * BANKS != N_SLOT) || (ROWS != (1 << ROW_W))) begin : g_bad_shape
    $error("rw_dbuf: N_SLOT must be three banks of a power-of-two depth");
  end

  // Reads and writes name allocated slots
  a_fr_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!i_fr_vld || alloc_map[i_fr_slot]))
  else $error("rw_dbuf: fabric read of free slot %0d", i_fr_slot);

  a_lr_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!i_lr_vld || alloc_map[i_lr_slot]))
  else $error("rw_dbuf: link read of free slot %0d", i_lr_slot);

  a_fw_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!i_fw_vld || alloc_map[i_fw_slot]))
  else $error("rw_dbuf: fabric write to free slot %0d", i_fw_slot);

  a_lw_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!i_lw_vld || alloc_map[i_lw_slot]))
  else $error("rw_dbuf: link write to free slot %0d", i_lw_slot);

  // Each write port alternates beat 0 and beat 1 of one slot
  logic     lw_last_r;
  rw_slot_t lw_last_slot_r;
  logic     fw_last_r;
  rw_slot_t fw_last_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lw_last_r <= 1'b1;
      fw_last_r <= 1'b1;
    end else begin
      if (i_lw_vld) begin
        lw_last_r <= i_lw_beat;
      end
      if (i_fw_vld) begin
        fw_last_r <= i_fw_beat;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lw_vld) begin
      lw_last_slot_r <= i_lw_slot;
    end
    if (i_fw_vld) begin
      fw_last_slot_r <= i_fw_slot;
    end
  end

  a_lw_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_lw_vld || (i_lw_beat != lw_last_r) && (!i_lw_beat || (i_lw_slot == lw_last_slot_r))))
  else $error("rw_dbuf: link beat %0d of slot %0d out of order", i_lw_beat, i_lw_slot);

  a_fw_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_fw_vld || (i_fw_beat != fw_last_r) && (!i_fw_beat || (i_fw_slot == fw_last_slot_r))))
  else $error("rw_dbuf: fabric beat %0d of slot %0d out of order", i_fw_beat, i_fw_slot);

  // The staging register is free whenever a fabric beat must wait, and a
  // staged beat loses its RAM in two cycles running at most
  a_stage_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!fw_stage || st_room))
  else $error("rw_dbuf: fabric beat for slot %0d with the staging register full", i_fw_slot);

  logic st_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_wait_r <= 1'b0;
    end else begin
      st_wait_r <= st_vld_r && !st_go;
    end
  end

  // A link beat and a fabric beat written together use different write buses
  a_bus_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(lw_go && st_go && (i_lw_beat == st_beat_r)) && !(lw_go && fw_go && (i_lw_beat == i_fw_beat)))
  else $error("rw_dbuf: link and fabric beats of one beat number written in one cycle");

  a_fab_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(st_go && fw_go))
  else $error("rw_dbuf: staged and fresh fabric beats written in one cycle");

  a_stage_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!st_wait_r || st_go))
  else $error("rw_dbuf: staged fabric beat of slot %0d held back twice", st_slot_r);

  // The gated staging flops change only after a cycle that staged a beat
  a_stage_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      fw_stage
  ) || ((st_data_r == $past(
      st_data_r
  )) && (st_slot_r == $past(
      st_slot_r
  )) && (st_beat_r == $past(
      st_beat_r
  ))))
  else $error("rw_dbuf: staging register changed without a staged beat");

  // A staged beat lands in a slot that is still allocated
  a_stage_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!st_vld_r || alloc_map[st_slot_r]))
  else $error("rw_dbuf: staged fabric beat for slot %0d after the slot was freed", st_slot_r);

`ifndef SYNTHESIS
  // Every beat written since its slot was allocated, for the check only
  logic [N_SLOT-1:0][1:0] beat_vld_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_vld_r <= '0;
    end else begin
      if (i_alloc_vld) begin
        beat_vld_r[o_free_id[0]] <= 2'b00;
        if (i_alloc_two) begin
          beat_vld_r[o_free_id[1]] <= 2'b00;
        end
      end
      if (lw_go) begin
        beat_vld_r[i_lw_slot][i_lw_beat] <= 1'b1;
      end
      if (st_go) begin
        beat_vld_r[st_slot_r][st_beat_r] <= 1'b1;
      end
      if (fw_go) begin
        beat_vld_r[i_fw_slot][i_fw_beat] <= 1'b1;
      end
    end
  end

  // A grant needs a beat written in an earlier cycle
  for (genvar p = 0; p < N_RD; p++) begin : g_rd_chk
    a_gnt_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!rd_gnt[p] || beat_vld_r[rd_slot[p]][rd_beat[p]]))
    else
      $error(
          "rw_dbuf: read %0d of slot %0d beat %0d granted before its write",
          p,
          rd_slot[p],
          rd_beat[p]
      );
  end
`endif

  // One access per RAM
  for (genvar r = 0; r < N_RAM; r++) begin : g_ram_chk
    a_ram_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((32'(ram_lw[r]) + 32'(ram_st[r]) + 32'(ram_fw[r]) + 32'(ram_rd[r][0]) +
        32'(ram_rd[r][1])) <= 1))
    else $error("rw_dbuf: two accesses on RAM %0d", r);
  end

endmodule
