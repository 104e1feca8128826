// =============================================================================
// rw_dbuf.sv
// Data buffer, line slots in banked single-port RAM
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

    // Fabric ingress write
    input  logic     i_fw_vld,
    input  rw_slot_t i_fw_slot,
    input  logic     i_fw_beat,
    input  rw_beat_t i_fw_data,
    output logic     o_fw_rdy,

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

    // Link transmit line read
    input  logic     i_lr_vld,
    input  rw_slot_t i_lr_slot,
    input  logic     i_lr_free,
    output logic     o_lr_gnt,
    output logic     o_lr_dvld,
    output logic     o_lr_beat,
    output rw_beat_t o_lr_data,

    // Occupancy
    output logic [SLOT_IDX_W:0] o_used
);

  // ---------------------------------------------------------------------------
  // Organization
  // ---------------------------------------------------------------------------

  // Three line-wide banks, each a block of consecutive slots. Every access
  // reads or writes a whole line, so four streams of one beat a cycle need two
  // bank accesses a cycle at most.
  localparam int BANKS = 3;
  localparam int BANK_W = $clog2(BANKS);
  localparam int ROWS = N_SLOT / BANKS;
  localparam int ROW_W = SLOT_IDX_W - BANK_W;
  localparam int N_RD = 2;
  localparam int RD_FAB = 0;
  localparam int RD_LNK = 1;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [LINE_W-1:0] line_t;

  logic live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot allocation
  // ---------------------------------------------------------------------------

  logic     [  N_RD-1:0] rd_free_vld;
  rw_slot_t [  N_RD-1:0] rd_free_id;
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
      .i_free_vld ({rd_free_vld, i_efree_vld}),
      .i_free_id  ({rd_free_id, i_efree_id}),
      .o_alloc_map(alloc_map),
      .o_used     (o_used)
  );

  // ---------------------------------------------------------------------------
  // Write staging
  // ---------------------------------------------------------------------------

  // Each write port assembles a line and holds it until its bank is free. A
  // line gives way to reads for one cycle at most, so the link line is always
  // written before the next beat 1 can arrive.
  logic     lw_wq_rdy;
  logic     lw_head_vld;
  rw_slot_t lw_head_slot;
  line_t    lw_head_line;
  logic     lw_urgent;
  logic     lw_go;
  logic     fw_wq_rdy;
  logic     fw_acc;
  logic     fw_head_vld;
  rw_slot_t fw_head_slot;
  line_t    fw_head_line;
  logic     fw_urgent;
  logic     fw_go;

  rw_dbuf_wq #(
      .NAME("link")
  ) u_lw (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_vld      (i_lw_vld),
      .i_slot     (i_lw_slot),
      .i_beat     (i_lw_beat),
      .i_data     (i_lw_data),
      .o_rdy      (lw_wq_rdy),
      .o_line_vld (lw_head_vld),
      .o_line_slot(lw_head_slot),
      .o_line_data(lw_head_line),
      .o_urgent   (lw_urgent),
      .i_go       (lw_go)
  );

  assign o_fw_rdy = live_r && fw_wq_rdy;
  assign fw_acc   = i_fw_vld && o_fw_rdy;

  rw_dbuf_wq #(
      .NAME("fabric")
  ) u_fw (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_vld      (fw_acc),
      .i_slot     (i_fw_slot),
      .i_beat     (i_fw_beat),
      .i_data     (i_fw_data),
      .o_rdy      (fw_wq_rdy),
      .o_line_vld (fw_head_vld),
      .o_line_slot(fw_head_slot),
      .o_line_data(fw_head_line),
      .o_urgent   (fw_urgent),
      .i_go       (fw_go)
  );

  // ---------------------------------------------------------------------------
  // Line valid
  // ---------------------------------------------------------------------------

  logic [N_SLOT-1:0] line_vld_r;
  logic [N_SLOT-1:0] line_set;
  logic [N_SLOT-1:0] line_clr;

  always_comb begin
    line_set = '0;
    line_clr = '0;
    if (lw_go) begin
      line_set[lw_head_slot] = 1'b1;
    end
    if (fw_go) begin
      line_set[fw_head_slot] = 1'b1;
    end
    if (i_alloc_vld) begin
      line_clr[o_free_id[0]] = 1'b1;
      if (i_alloc_two) begin
        line_clr[o_free_id[1]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_vld_r <= '0;
    end else begin
      line_vld_r <= (line_vld_r | line_set) & ~line_clr;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank arbitration
  // ---------------------------------------------------------------------------

  // Order on a bank: a line write that already waited a cycle (link first),
  // then reads taking turns, then a fresh line write (link first)
  logic     [ N_RD-1:0]           rd_vld;
  rw_slot_t [ N_RD-1:0]           rd_slot;
  logic     [ N_RD-1:0]           rd_free;
  logic     [ N_RD-1:0]           rd_ready;
  logic     [ N_RD-1:0]           rd_want;
  logic     [ N_RD-1:0]           rd_gnt;
  logic                           rd_turn_r;
  logic                           rd_clash;

  logic     [BANKS-1:0]           bank_lw;
  logic     [BANKS-1:0]           bank_fw;
  logic     [BANKS-1:0][N_RD-1:0] bank_rd;
  logic     [BANKS-1:0]           bank_en;
  logic     [BANKS-1:0]           bank_we;
  row_t     [BANKS-1:0]           bank_row;
  line_t    [BANKS-1:0]           bank_wdata;
  line_t    [BANKS-1:0]           bank_rdata;

  bank_t    [ N_RD-1:0]           rd_bank;
  row_t     [ N_RD-1:0]           rd_row;
  bank_t                          lw_bank;
  row_t                           lw_row;
  bank_t                          fw_bank;
  row_t                           fw_row;

  assign rd_vld  = {i_lr_vld, i_fr_vld};
  assign rd_slot = {i_lr_slot, i_fr_slot};
  assign rd_free = {i_lr_free, i_fr_free};

  // Slot split into bank and row
  always_comb begin
    for (int p = 0; p < N_RD; p++) begin
      {rd_bank[p], rd_row[p]} = rd_slot[p];
    end
  end

  assign {lw_bank, lw_row} = lw_head_slot;
  assign {fw_bank, fw_row} = fw_head_slot;

  always_comb begin
    for (int p = 0; p < N_RD; p++) begin
      rd_want[p] = rd_vld[p] && rd_ready[p] && line_vld_r[rd_slot[p]];
    end
  end

  always_comb begin
    rd_gnt   = '0;
    lw_go    = 1'b0;
    fw_go    = 1'b0;
    rd_clash = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      logic [N_RD-1:0] want;
      logic            lw_here;
      logic            fw_here;
      lw_here = lw_head_vld && (lw_bank == bank_t'(b));
      fw_here = fw_head_vld && (fw_bank == bank_t'(b));
      for (int p = 0; p < N_RD; p++) begin
        want[p] = rd_want[p] && (rd_bank[p] == bank_t'(b));
      end
      bank_lw[b] = 1'b0;
      bank_fw[b] = 1'b0;
      bank_rd[b] = '0;
      if (lw_here && lw_urgent) begin
        bank_lw[b] = 1'b1;
      end else if (fw_here && fw_urgent) begin
        bank_fw[b] = 1'b1;
      end else if (want == 2'b11) begin
        rd_clash   = 1'b1;
        bank_rd[b] = rd_turn_r ? 2'b10 : 2'b01;
      end else if (want != '0) begin
        bank_rd[b] = want;
      end else if (lw_here) begin
        bank_lw[b] = 1'b1;
      end else begin
        bank_fw[b] = fw_here;
      end
      rd_gnt = rd_gnt | bank_rd[b];
      lw_go  = lw_go | bank_lw[b];
      fw_go  = fw_go | bank_fw[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_turn_r <= 1'b0;
    end else if (rd_clash) begin
      rd_turn_r <= !rd_turn_r;
    end
  end

  assign o_fr_gnt = rd_gnt[RD_FAB];
  assign o_lr_gnt = rd_gnt[RD_LNK];

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_en[b]    = bank_lw[b] || bank_fw[b] || (bank_rd[b] != '0);
      bank_we[b]    = bank_lw[b] || bank_fw[b];
      bank_wdata[b] = bank_lw[b] ? lw_head_line : fw_head_line;
      bank_row[b]   = bank_rd[b][RD_LNK] ? rd_row[RD_LNK] : rd_row[RD_FAB];
      if (bank_lw[b]) begin
        bank_row[b] = lw_row;
      end else if (bank_fw[b]) begin
        bank_row[b] = fw_row;
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    rw_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(LINE_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_row[b]),
        .i_wdata(bank_wdata[b]),
        .o_rdata(bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------

  logic     [N_RD-1:0] rd_dvld;
  logic     [N_RD-1:0] rd_beat;
  rw_beat_t [N_RD-1:0] rd_data;

  for (genvar p = 0; p < N_RD; p++) begin : g_rd
    rw_dbuf_rd #(
        .BANKS(BANKS)
    ) u_rd (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_vld       (rd_vld[p]),
        .i_slot      (rd_slot[p]),
        .i_free      (rd_free[p]),
        .i_gnt       (rd_gnt[p]),
        .o_ready     (rd_ready[p]),
        .i_bank_rdata(bank_rdata),
        .o_dvld      (rd_dvld[p]),
        .o_beat      (rd_beat[p]),
        .o_data      (rd_data[p]),
        .o_free_vld  (rd_free_vld[p]),
        .o_free_id   (rd_free_id[p])
    );
  end

  assign o_fr_dvld = rd_dvld[RD_FAB];
  assign o_fr_beat = rd_beat[RD_FAB];
  assign o_fr_data = rd_data[RD_FAB];
  assign o_lr_dvld = rd_dvld[RD_LNK];
  assign o_lr_beat = rd_beat[RD_LNK];
  assign o_lr_data = rd_data[RD_LNK];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  if ((ROWS * BANKS != N_SLOT) || (ROWS != (1 << ROW_W))) begin : g_bad_shape
    $error("rw_dbuf: N_SLOT must be three banks of a power-of-two depth");
  end

  // No read of an unallocated slot
  a_fr_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!i_fr_vld || alloc_map[i_fr_slot]))
  else $error("rw_dbuf: fabric read of free slot %0d", i_fr_slot);

  a_lr_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!i_lr_vld || alloc_map[i_lr_slot]))
  else $error("rw_dbuf: link read of free slot %0d", i_lr_slot);

  // No write to an unallocated slot
  a_fw_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!fw_acc || alloc_map[i_fw_slot]))
  else $error("rw_dbuf: fabric write to free slot %0d", i_fw_slot);

  a_lw_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!i_lw_vld || alloc_map[i_lw_slot]))
  else $error("rw_dbuf: link write to free slot %0d", i_lw_slot);

  // Fabric write handshake: a beat is held until taken
  a_fw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!$past(
      i_fw_vld && !o_fw_rdy
  ) || (i_fw_vld && (i_fw_slot == $past(
      i_fw_slot
  )) && (i_fw_beat == $past(
      i_fw_beat
  )))))
  else $error("rw_dbuf: fabric write withdrawn before it was taken");

  // The link staging always has room, because nothing can refuse it
  a_lw_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!i_lw_vld || lw_wq_rdy))
  else $error("rw_dbuf: link beat for slot %0d with the staging full", i_lw_slot);

  // A link line that waited a cycle is written in the next
  a_lw_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!lw_head_vld || !lw_urgent || lw_go))
  else $error("rw_dbuf: link line write held back twice");

  // A grant needs a written line
  for (genvar p = 0; p < N_RD; p++) begin : g_rd_chk
    a_gnt_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (!rd_gnt[p] || line_vld_r[rd_slot[p]]))
    else $error("rw_dbuf: read %0d granted before its line was written", p);
  end

  // One access per bank
  for (genvar b = 0; b < BANKS; b++) begin : g_bank_chk
    a_bank_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((32'(bank_lw[b]) + 32'(bank_fw[b]) + 32'(bank_rd[b][0]) + 32'(bank_rd[b][1])) <= 1))
    else $error("rw_dbuf: two accesses on bank %0d", b);
  end

endmodule
