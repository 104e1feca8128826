// =============================================================================
// rw_ram_tb.sv
// RAM wrapper testbench, every shape the bridge uses
// =============================================================================

module rw_ram_tb;

  import rw_ram_pkg::*;
  import rw_cfg_pkg::*;
  import rw_pkg::*;

  // ---------------------------------------------------------------------------
  // Shapes and expected tilings
  // ---------------------------------------------------------------------------

  localparam int SFW = $bits(rw_sfway_t);
  localparam int ENTW = $bits(rw_trk_ent_t);
  localparam int HDRW = $bits(rw_lhdr_t);
  localparam int N_IENT = N_ITRK + N_SNP_OUT + N_SNP_IN;
  localparam int DB_ROWS = N_SLOT / 3;

`ifdef RW_REDUCED
  localparam rw_mac_e EXP_SF = MAC_SP_128X64;
  localparam rw_mac_e EXP_DBUF = MAC_SP_64X256;
  localparam rw_mac_e EXP_OTRK = MAC_RF_64X64;
  localparam rw_mac_e EXP_ITRK = MAC_RF_64X64;
  localparam rw_mac_e EXP_LNK_REQ = MAC_RF_32X46;
  localparam rw_mac_e EXP_LNK_DAT = MAC_RF_64X64;
  localparam rw_mac_e EXP_LNK_SNP = MAC_RF_64X64;
`else
  localparam rw_mac_e EXP_SF = MAC_SP_2048X39;
  localparam rw_mac_e EXP_DBUF = MAC_SP_64X256;
  localparam rw_mac_e EXP_OTRK = MAC_RF_128X64;
  localparam rw_mac_e EXP_ITRK = MAC_RF_128X64;
  localparam rw_mac_e EXP_LNK_REQ = MAC_RF_128X64;
  localparam rw_mac_e EXP_LNK_DAT = MAC_RF_128X64;
  localparam rw_mac_e EXP_LNK_SNP = MAC_RF_128X64;
`endif
  localparam rw_mac_e EXP_LNK_RSP = MAC_RF_128X64;

  localparam int N_SP = 5;
  localparam int N_1R1W = 9;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------

  logic              clk;
  logic              rst_n;
  int                sp_errors[  N_SP];
  logic [  N_SP-1:0] sp_done;
  int                rf_errors[N_1R1W];
  logic [N_1R1W-1:0] rf_done;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    clk   = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Single-port shapes
  // ---------------------------------------------------------------------------

  rw_ram_chk_sp #(
      .NAME  ("sf_bank"),
      .DEPTH (SF_SETS / 2),
      .WIDTH (SFW),
      .EXPECT(EXP_SF)
  ) u_sf (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_errors(sp_errors[0]),
      .o_done  (sp_done[0])
  );

  rw_ram_chk_sp #(
      .NAME  ("dbuf_bank"),
      .DEPTH (DB_ROWS),
      .WIDTH (LINE_W),
      .EXPECT(EXP_DBUF)
  ) u_dbuf (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_errors(sp_errors[1]),
      .o_done  (sp_done[1])
  );

  rw_ram_chk_sp #(
      .NAME  ("table_sp"),
      .DEPTH (TBL_DEPTH),
      .WIDTH (TBL_W),
      .EXPECT(MAC_SP_128X64)
  ) u_table_sp (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_errors(sp_errors[2]),
      .o_done  (sp_done[2])
  );

  rw_ram_chk_sp #(
      .NAME  ("flop_sp"),
      .DEPTH (12),
      .WIDTH (BEAT_W),
      .STORE (STORE_FLOP),
      .EXPECT(MAC_FLOP)
  ) u_flop_sp (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_errors(sp_errors[3]),
      .o_done  (sp_done[3])
  );

  rw_ram_chk_sp #(
      .NAME  ("macro_sp"),
      .DEPTH (16),
      .WIDTH (32),
      .STORE (STORE_MACRO),
      .EXPECT(MAC_SP_128X64)
  ) u_macro_sp (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_errors(sp_errors[4]),
      .o_done  (sp_done[4])
  );

  // ---------------------------------------------------------------------------
  // Register file shapes
  // ---------------------------------------------------------------------------

  rw_ram_chk_1r1w #(
      .NAME  ("otrk"),
      .DEPTH (N_OTRK),
      .WIDTH (ENTW),
      .EXPECT(EXP_OTRK)
  ) u_otrk (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_errors(rf_errors[0]),
      .o_done  (rf_done[0])
  );

  rw_ram_chk_1r1w #(
      .NAME  ("itrk"),
      .DEPTH (N_IENT),
      .WIDTH (ENTW),
      .EXPECT(EXP_ITRK)
  ) u_itrk (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_errors(rf_errors[1]),
      .o_done  (rf_done[1])
  );

  rw_ram_chk_1r1w #(
      .NAME  ("table"),
      .DEPTH (TBL_DEPTH),
      .WIDTH (TBL_W),
      .EXPECT(MAC_RF_128X64)
  ) u_table (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_errors(rf_errors[2]),
      .o_done  (rf_done[2])
  );

  rw_ram_chk_1r1w #(
      .NAME  ("lnk_req_q"),
      .DEPTH (LNK_REQ_Q),
      .WIDTH (HDRW),
      .EXPECT(EXP_LNK_REQ)
  ) u_lnk_req (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_errors(rf_errors[3]),
      .o_done  (rf_done[3])
  );

  rw_ram_chk_1r1w #(
      .NAME  ("lnk_dat_q"),
      .DEPTH (LNK_DAT_Q),
      .WIDTH (HDRW),
      .EXPECT(EXP_LNK_DAT)
  ) u_lnk_dat (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_errors(rf_errors[4]),
      .o_done  (rf_done[4])
  );

  rw_ram_chk_1r1w #(
      .NAME  ("lnk_snp_q"),
      .DEPTH (LNK_SNP_Q),
      .WIDTH (HDRW),
      .EXPECT(EXP_LNK_SNP)
  ) u_lnk_snp (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_errors(rf_errors[5]),
      .o_done  (rf_done[5])
  );

  rw_ram_chk_1r1w #(
      .NAME  ("lnk_rsp_q"),
      .DEPTH (LNK_RSP_Q),
      .WIDTH (HDRW),
      .EXPECT(EXP_LNK_RSP)
  ) u_lnk_rsp (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_errors(rf_errors[6]),
      .o_done  (rf_done[6])
  );

  // Retry lists, a macro at both sizes
  rw_ram_chk_1r1w #(
      .NAME  ("retry_list"),
      .DEPTH (N_TRK),
      .WIDTH (TRK_IDX_W),
      .STORE (STORE_MACRO),
      .EXPECT(MAC_RF_128X64)
  ) u_retry_list (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_errors(rf_errors[7]),
      .o_done  (rf_done[7])
  );

  rw_ram_chk_1r1w #(
      .NAME  ("flop_1r1w"),
      .DEPTH (128),
      .WIDTH (64),
      .STORE (STORE_FLOP),
      .EXPECT(MAC_FLOP)
  ) u_flop_1r1w (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_errors(rf_errors[8]),
      .o_done  (rf_done[8])
  );

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------

  initial begin
    int total;
    int cycles;
    cycles = 0;
    while (!((&sp_done) && (&rf_done)) && cycles < 100_000) begin
      @(posedge clk);
      cycles++;
    end
    total = 0;
    for (int i = 0; i < N_SP; i++) begin
      total += sp_errors[i];
    end
    for (int i = 0; i < N_1R1W; i++) begin
      total += rf_errors[i];
    end
    if (cycles >= 100_000) begin
      $display("FAIL rw_ram_tb: time-out");
    end else if (total != 0) begin
      $display("FAIL rw_ram_tb: %0d error(s)", total);
    end else begin
      $display("PASS rw_ram_tb: %0d cycles", cycles);
    end
    $finish;
  end

endmodule
