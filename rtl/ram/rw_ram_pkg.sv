// =============================================================================
// rw_ram_pkg.sv
// ASAP7 macro shapes and tiling choice
// =============================================================================

package rw_ram_pkg;

  // Placement halo on each side, in units of 10 nm
  localparam int HALO = 200;

  // Fixed cost of one more macro (power straps, pin access), in units of
  // 100 square nm. Without it a row of 25 narrow macros can beat 2 wide ones.
  localparam longint MACRO_COST = 64'd4_000_000;

  // ---------------------------------------------------------------------------
  // Macro kinds
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    MAC_FLOP       = 4'd0,
    MAC_SP_256X256 = 4'd1,
    MAC_SP_64X256  = 4'd2,
    MAC_SP_2048X39 = 4'd3,
    MAC_SP_128X64  = 4'd4,
    MAC_SP_256X32  = 4'd5,
    MAC_SP_256X34  = 4'd6,
    MAC_SP_64X21   = 4'd7,
    MAC_SP_64X25   = 4'd8,
    MAC_SP_64X28   = 4'd9,
    MAC_RF_128X64  = 4'd10,
    MAC_RF_64X64   = 4'd11,
    MAC_RF_32X46   = 4'd12
  } rw_mac_e;

  // Storage of a wrapper instance. Every instance states it, and the choice
  // does not depend on the size set, so the reduced build places the same
  // arrays as macros as the full one.
  typedef enum logic {
    STORE_FLOP  = 1'b0,
    STORE_MACRO = 1'b1
  } rw_store_e;

  localparam rw_mac_e SP_FIRST = MAC_SP_256X256;
  localparam rw_mac_e SP_LAST = MAC_SP_64X28;
  localparam rw_mac_e RF_FIRST = MAC_RF_128X64;
  localparam rw_mac_e RF_LAST = MAC_RF_32X46;

  // ---------------------------------------------------------------------------
  // Macro shapes
  // ---------------------------------------------------------------------------

  // Words, bits, and footprint in units of 10 nm from the LEF SIZE lines
  typedef struct packed {
    int depth;
    int width;
    int size_x;
    int size_y;
  } rw_mac_shape_t;

  function automatic rw_mac_shape_t mac_shape(rw_mac_e kind);
    case (kind)
      MAC_SP_256X256: mac_shape = '{depth: 256, width: 256, size_x: 3325, size_y: 8400};
      MAC_SP_64X256:  mac_shape = '{depth: 64, width: 256, size_x: 3325, size_y: 4680};
      MAC_SP_2048X39: mac_shape = '{depth: 2048, width: 39, size_x: 2033, size_y: 16660};
      MAC_SP_128X64:  mac_shape = '{depth: 128, width: 64, size_x: 1672, size_y: 2160};
      MAC_SP_256X32:  mac_shape = '{depth: 256, width: 32, size_x: 836, size_y: 4200};
      MAC_SP_256X34:  mac_shape = '{depth: 256, width: 34, size_x: 893, size_y: 4200};
      MAC_SP_64X21:   mac_shape = '{depth: 64, width: 21, size_x: 551, size_y: 1120};
      MAC_SP_64X25:   mac_shape = '{depth: 64, width: 25, size_x: 1311, size_y: 600};
      MAC_SP_64X28:   mac_shape = '{depth: 64, width: 28, size_x: 1463, size_y: 600};
      MAC_RF_128X64:  mac_shape = '{depth: 128, width: 64, size_x: 836, size_y: 3360};
      MAC_RF_64X64:   mac_shape = '{depth: 64, width: 64, size_x: 836, size_y: 2800};
      MAC_RF_32X46:   mac_shape = '{depth: 32, width: 46, size_x: 608, size_y: 1680};
      default:        mac_shape = '{depth: 1, width: 1, size_x: 0, size_y: 0};
    endcase
  endfunction

  function automatic int mac_depth(rw_mac_e kind);
    mac_depth = mac_shape(kind).depth;
  endfunction

  function automatic int mac_width(rw_mac_e kind);
    mac_width = mac_shape(kind).width;
  endfunction

  // ---------------------------------------------------------------------------
  // Tiling
  // ---------------------------------------------------------------------------

  function automatic int tile_rows(int depth, rw_mac_e kind);
    tile_rows = (depth + mac_depth(kind) - 1) / mac_depth(kind);
  endfunction

  function automatic int tile_cols(int width, rw_mac_e kind);
    tile_cols = (width + mac_width(kind) - 1) / mac_width(kind);
  endfunction

  // Footprint of the whole tiling with halos, plus the cost per macro
  function automatic longint tile_area(int depth, int width, rw_mac_e kind);
    int     size_x;
    int     size_y;
    longint per_macro;
    size_x    = mac_shape(kind).size_x + 2 * HALO;
    size_y    = mac_shape(kind).size_y + 2 * HALO;
    per_macro = longint'(size_x) * longint'(size_y) + MACRO_COST;
    tile_area = per_macro * longint'(tile_rows(depth, kind)) * longint'(tile_cols(width, kind));
  endfunction

  function automatic rw_mac_e pick_macro(int depth, int width, rw_mac_e first, rw_mac_e last,
                                         rw_store_e store);
    rw_mac_e kind;
    longint  best_area;
    longint  area;
    if (store == STORE_FLOP) begin
      return MAC_FLOP;
    end
    pick_macro = first;
    best_area  = tile_area(depth, width, first);
    for (int k = int'(first) + 1; k <= int'(last); k++) begin
      kind = rw_mac_e'(k);
      area = tile_area(depth, width, kind);
      if (area < best_area) begin
        pick_macro = kind;
        best_area  = area;
      end
    end
  endfunction

  function automatic rw_mac_e pick_sp(int depth, int width, rw_store_e store);
    pick_sp = pick_macro(depth, width, SP_FIRST, SP_LAST, store);
  endfunction

  function automatic rw_mac_e pick_1r1w(int depth, int width, rw_store_e store);
    pick_1r1w = pick_macro(depth, width, RF_FIRST, RF_LAST, store);
  endfunction

endpackage
