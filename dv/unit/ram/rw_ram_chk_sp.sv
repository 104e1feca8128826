// =============================================================================
// rw_ram_chk_sp.sv
// Random check of one single-port wrapper
// =============================================================================

module rw_ram_chk_sp
  import rw_ram_pkg::*;
#(
    parameter string     NAME   = "sp",
    parameter int        DEPTH  = 256,
    parameter int        WIDTH  = 32,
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

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  rw_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .STORE(STORE)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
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
    got = pick_sp(DEPTH, WIDTH, STORE);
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
  // Stimulus: a write sweep of every word, then random traffic
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en      <= 1'b0;
      we      <= 1'b0;
      addr    <= '0;
      wdata   <= '0;
      cycle   <= 0;
      exp_vld <= 1'b0;
      errors  <= (pick_sp(DEPTH, WIDTH, STORE) == EXPECT) ? 0 : 1;
      o_done  <= 1'b0;
      for (int i = 0; i < DEPTH; i++) begin
        known[i] <= 1'b0;
      end
    end else begin
      // Model of the operation presented in this cycle
      exp_vld <= en && !we && known[addr];
      if (en && !we) begin
        exp_data <= model[addr];
      end
      if (en && we) begin
        model[addr] <= wdata;
        known[addr] <= 1'b1;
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
        en    <= 1'b1;
        we    <= 1'b1;
        addr  <= ADDR_W'(DEPTH - 1 - cycle);
        wdata <= rand_word();
      end else if (cycle < DEPTH + CYCLES) begin
        en    <= ($urandom_range(7) != 0);
        we    <= ($urandom_range(2) == 0);
        addr  <= rand_addr();
        wdata <= rand_word();
      end else begin
        en     <= 1'b0;
        o_done <= (cycle > DEPTH + CYCLES + 2);
      end
    end
  end

  assign o_errors = errors;

endmodule
