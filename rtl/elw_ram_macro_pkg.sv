// RAM macro shapes

package elw_ram_macro_pkg;

  // Give each group of this many output bits its own copy of the read
  // select registers, so that no select drives the whole word
  localparam int unsigned SELECT_GROUP_BITS = 16;

  // Count a placement halo of 2 um on each side when comparing tilings
  localparam int unsigned MACRO_HALO_NM = 2000;

  typedef struct packed {
    int unsigned words_log2;
    int unsigned bits;
    int unsigned width_nm;
    int unsigned height_nm;
  } macro_shape_t;

  // One-port macros without write mask
  typedef enum int unsigned {
    FAKERAM7_128X64,
    FAKERAM7_2048X39,
    FAKERAM7_256X256,
    FAKERAM7_256X32,
    FAKERAM7_256X34,
    FAKERAM7_64X21,
    FAKERAM7_64X25,
    FAKERAM7_64X256,
    FAKERAM7_64X28,
    FAKERAM_256X128,
    FAKERAM_256X64,
    FAKERAM_32X46,
    FAKERAM_512X8,
    FAKERAM_64X20,
    FAKERAM_64X22
  } one_port_macro_e;

  localparam int unsigned ONE_PORT_MACROS = 15;

  localparam macro_shape_t ONE_PORT_SHAPES[ONE_PORT_MACROS] = '{
      '{words_log2: 7, bits: 64, width_nm: 16720, height_nm: 21600},
      '{words_log2: 11, bits: 39, width_nm: 20330, height_nm: 166600},
      '{words_log2: 8, bits: 256, width_nm: 33250, height_nm: 84000},
      '{words_log2: 8, bits: 32, width_nm: 8360, height_nm: 42000},
      '{words_log2: 8, bits: 34, width_nm: 8930, height_nm: 42000},
      '{words_log2: 6, bits: 21, width_nm: 5510, height_nm: 11200},
      '{words_log2: 6, bits: 25, width_nm: 13110, height_nm: 6000},
      '{words_log2: 6, bits: 256, width_nm: 33250, height_nm: 46800},
      '{words_log2: 6, bits: 28, width_nm: 14630, height_nm: 6000},
      '{words_log2: 8, bits: 128, width_nm: 16720, height_nm: 84000},
      '{words_log2: 8, bits: 64, width_nm: 16720, height_nm: 42000},
      '{words_log2: 5, bits: 46, width_nm: 6080, height_nm: 11200},
      '{words_log2: 9, bits: 8, width_nm: 4180, height_nm: 42000},
      '{words_log2: 6, bits: 20, width_nm: 5320, height_nm: 11200},
      '{words_log2: 6, bits: 22, width_nm: 5890, height_nm: 11200}
  };

  // Two-port register files, one read and one write port
  typedef enum int unsigned {
    FAKEREGFILE_128X64,
    FAKEREGFILE_32X46,
    FAKEREGFILE_64X64
  } two_port_macro_e;

  localparam int unsigned TWO_PORT_MACROS = 3;

  localparam macro_shape_t TWO_PORT_SHAPES[TWO_PORT_MACROS] = '{
      '{words_log2: 7, bits: 64, width_nm: 8360, height_nm: 33600},
      '{words_log2: 5, bits: 46, width_nm: 6080, height_nm: 16800},
      '{words_log2: 6, bits: 64, width_nm: 8360, height_nm: 28000}
  };

  // Count macro rows for a depth
  function automatic int unsigned tile_rows(int unsigned depth, int unsigned words_log2);
    return (depth + (1 << words_log2) - 1) >> words_log2;
  endfunction

  // Count macro columns for a width
  function automatic int unsigned tile_columns(int unsigned width, int unsigned bits);
    return (width + bits - 1) / bits;
  endfunction

  // Sum the footprint of a tiling with halos, in square nanometres
  function automatic longint unsigned tile_footprint(int unsigned width, int unsigned depth,
                                                     macro_shape_t shape);
    longint unsigned macro_footprint;
    longint unsigned macros;
    macro_footprint = (longint'(shape.width_nm) + longint'(2 * MACRO_HALO_NM)) *
        (longint'(shape.height_nm) + longint'(2 * MACRO_HALO_NM));
    macros = longint'(tile_rows(depth, shape.words_log2)) *
        longint'(tile_columns(width, shape.bits));
    return macros * macro_footprint;
  endfunction

  // Pick the one-port shape with the smallest footprint, the first on a tie
  function automatic one_port_macro_e pick_one_port(int unsigned width, int unsigned depth);
    one_port_macro_e best;
    longint unsigned best_footprint;
    best = one_port_macro_e'(0);
    best_footprint = tile_footprint(width, depth, ONE_PORT_SHAPES[0]);
    for (int unsigned shape = 1; shape < ONE_PORT_MACROS; shape++) begin
      if (tile_footprint(width, depth, ONE_PORT_SHAPES[shape]) < best_footprint) begin
        best = one_port_macro_e'(shape);
        best_footprint = tile_footprint(width, depth, ONE_PORT_SHAPES[shape]);
      end
    end
    return best;
  endfunction

  // Pick the two-port shape with the smallest footprint, the first on a tie
  function automatic two_port_macro_e pick_two_port(int unsigned width, int unsigned depth);
    two_port_macro_e best;
    longint unsigned best_footprint;
    best = two_port_macro_e'(0);
    best_footprint = tile_footprint(width, depth, TWO_PORT_SHAPES[0]);
    for (int unsigned shape = 1; shape < TWO_PORT_MACROS; shape++) begin
      if (tile_footprint(width, depth, TWO_PORT_SHAPES[shape]) < best_footprint) begin
        best = two_port_macro_e'(shape);
        best_footprint = tile_footprint(width, depth, TWO_PORT_SHAPES[shape]);
      end
    end
    return best;
  endfunction

endpackage
