// =============================================================================
// rw_ram_chk_1r1w.sv
// Random check of one register file wrapper
// =============================================================================

module rw_ram_chk_1r1w
  import rw_ram_pkg::*;
#(
    parameter string     NAME   = "1r1w",
    parameter int        DEPTH  = 128,
    parameter int        WIDTH  = 64,
    parameter rw_store_e STORE  = STORE_MACRO,
    parameter rw_mac_e   EXPECT = MAC_FLOP,
    parameter int        CYCLES = 4000
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output int   o_errors,
    output logic o_done
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  rw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .STORE(STORE)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata)
  );

  // ---------------------------------------------------------------------------
  // Reference array
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] model    [DEPTH];
  logic             known    [DEPTH];
  logic             exp_vld;
  logic [WIDTH-1:0] exp_data;
  int               cycle;
  int               errors;

  function automatic logic [WIDTH-1:0] rand_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] rand_addr();
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    rw_mac_e got;
    got = pick_1r1w(DEPTH, WIDTH, STORE);
    if (got == MAC_FLOP) begin
      $display("%s: %0d x %0d in flops", NAME, DEPTH, WIDTH);
    end else begin
      $display("%s: %0d x %0d on %s, %0d row(s) of %0d", NAME, DEPTH, WIDTH, got.name(), tile_rows(
               DEPTH, got), tile_cols(WIDTH, got));
    end
    if (got != EXPECT) begin
      $display("ERROR %s: tiled on %s, expected %s", NAME, got.name(), EXPECT.name());
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus: a write sweep of every word, then random traffic with about one
  // read in eight on the word being written
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    logic [ADDR_W-1:0] next_waddr;
    if (!i_rst_n) begin
      re      <= 1'b0;
      we      <= 1'b0;
      raddr   <= '0;
      waddr   <= '0;
      wdata   <= '0;
      cycle   <= 0;
      exp_vld <= 1'b0;
      errors  <= (pick_1r1w(DEPTH, WIDTH, STORE) == EXPECT) ? 0 : 1;
      o_done  <= 1'b0;
      for (int i = 0; i < DEPTH; i++) begin
        known[i] <= 1'b0;
      end
    end else begin
      // Model: a read returns the word as it was before this cycle's write
      exp_vld <= re && known[raddr];
      if (re) begin
        exp_data <= model[raddr];
      end
      if (we) begin
        model[waddr] <= wdata;
        known[waddr] <= 1'b1;
      end

      // Check of the read presented in the previous cycle
      if (exp_vld && rdata !== exp_data) begin
        errors <= errors + 1;
        if (errors < 5) begin
          $display("ERROR %s: cycle %0d read %h, expected %h", NAME, cycle, rdata, exp_data);
        end
      end

      // Next operation
      cycle <= cycle + 1;
      if (cycle < DEPTH) begin
        re    <= (cycle > 0);
        raddr <= ADDR_W'(cycle - 1);
        we    <= 1'b1;
        waddr <= ADDR_W'(cycle);
        wdata <= rand_word();
      end else if (cycle < DEPTH + CYCLES) begin
        next_waddr = rand_addr();
        we    <= ($urandom_range(3) != 0);
        waddr <= next_waddr;
        wdata <= rand_word();
        re    <= ($urandom_range(3) != 0);
        raddr <= ($urandom_range(7) == 0) ? next_waddr : rand_addr();
      end else begin
        re     <= 1'b0;
        we     <= 1'b0;
        o_done <= (cycle > DEPTH + CYCLES + 2);
      end
    end
  end

  assign o_errors = errors;

endmodule
