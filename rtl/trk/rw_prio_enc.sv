// =============================================================================
// rw_prio_enc.sv
// Lowest-set-bit priority encoder, log-depth tree
// =============================================================================

module rw_prio_enc #(
  parameter  int W     = 128,
  localparam int IDX_W = (W > 1) ? $clog2(W) : 1
) (
  input  logic [    W-1:0] i_vec,
  output logic             o_vld,
  output logic [IDX_W-1:0] o_idx
);

  localparam int LEVELS = $clog2(W);
  localparam int LEAVES = 1 << LEVELS;

  // ---------------------------------------------------------------------------
  // Tree
  // ---------------------------------------------------------------------------

  // A node at level l covers 2**l inputs, so its right child adds index bit
  // l-1 when the left child is empty.
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    localparam int NODES = LEAVES >> l;

    logic [NODES-1:0]            vld;
    logic [NODES-1:0][IDX_W-1:0] idx;

    if (l == 0) begin : g_leaf
      always_comb begin
        vld        = '0;
        vld[W-1:0] = i_vec;
      end
      assign idx = '0;
    end else begin : g_node
      for (genvar j = 0; j < NODES; j++) begin : g_pair
        assign vld[j] = g_level[l-1].vld[2*j] | g_level[l-1].vld[2*j+1];
        assign idx[j] = g_level[l-1].vld[2*j] ? g_level[l-1].idx[2*j] :
                        (g_level[l-1].idx[2*j+1] | IDX_W'(1 << (l - 1)));
      end
    end
  end

  assign o_vld = g_level[LEVELS].vld[0];
  assign o_idx = g_level[LEVELS].idx[0];

endmodule
