// ASAP7 SRAM and register-file macros and the rule that tiles an array onto them.
package tu_macro_pkg;

  // MACRO USE
  // Arrays up to MaxFlopBits stay in flops, matching the flow's SYNTH_MEMORY_MAX_BITS.
  localparam int unsigned MaxFlopBits = 4096;

`ifdef TU_ASAP7_MACROS
  localparam bit MacrosEnabled = 1'b1;
`else
  localparam bit MacrosEnabled = 1'b0;
`endif

  // MACRO TABLES
  // Footprints are in units of 10 nm, taken from the LEF files.
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned x_size;
    int unsigned y_size;
  } macro_t;

  localparam int unsigned NumOnePort = 15;
  localparam int unsigned NumTwoPort = 3;

  localparam macro_t OnePortMacros[NumOnePort] = '{
      '{depth: 2048, width: 39, x_size: 2033, y_size: 16660},
      '{depth: 256, width: 256, x_size: 3325, y_size: 8400},
      '{depth: 256, width: 128, x_size: 1672, y_size: 8400},
      '{depth: 256, width: 64, x_size: 1672, y_size: 4200},
      '{depth: 256, width: 34, x_size: 893, y_size: 4200},
      '{depth: 256, width: 32, x_size: 836, y_size: 4200},
      '{depth: 512, width: 8, x_size: 418, y_size: 4200},
      '{depth: 128, width: 64, x_size: 1672, y_size: 2160},
      '{depth: 64, width: 256, x_size: 3325, y_size: 4680},
      '{depth: 64, width: 28, x_size: 1463, y_size: 600},
      '{depth: 64, width: 25, x_size: 1311, y_size: 600},
      '{depth: 64, width: 22, x_size: 589, y_size: 1120},
      '{depth: 64, width: 21, x_size: 551, y_size: 1120},
      '{depth: 64, width: 20, x_size: 532, y_size: 1120},
      '{depth: 32, width: 46, x_size: 608, y_size: 1120}
  };

  localparam macro_t TwoPortMacros[NumTwoPort] = '{
      '{depth: 128, width: 64, x_size: 836, y_size: 3360},
      '{depth: 64, width: 64, x_size: 836, y_size: 2800},
      '{depth: 32, width: 46, x_size: 608, y_size: 1680}
  };

  // The placement halo on every side of a macro, as MACRO_PLACE_HALO in the flow.
  localparam int unsigned Halo = 200;

  // TILING
  // A tiling packs Lanes entries side by side in one macro word (register files only,
  // because a lane write needs the write mask), then Columns macros across and Rows
  // macros down. Lanes is a power of two so that the lane is a field of the address.
  typedef struct packed {
    int unsigned macro;
    int unsigned lanes;
    int unsigned columns;
    int unsigned rows;
  } tiling_t;

  // The constant functions below index the tables with int and read part of each entry.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic macro_t macro_of(bit two_port, int unsigned index);
    return two_port ? TwoPortMacros[index] : OnePortMacros[index];
  endfunction

  function automatic tiling_t tiling_of(bit two_port, int unsigned index, int unsigned depth,
                                        int unsigned width);
    macro_t  shape;
    tiling_t tiling;
    shape = macro_of(two_port, index);
    tiling.macro = index;
    tiling.lanes = 1;
    while (two_port && 2 * tiling.lanes * width <= shape.width &&
           tiling.lanes * shape.depth < depth) begin
      tiling.lanes = 2 * tiling.lanes;
    end
    tiling.columns = (tiling.lanes * width + shape.width - 1) / shape.width;
    tiling.rows = (depth + tiling.lanes * shape.depth - 1) / (tiling.lanes * shape.depth);
    return tiling;
  endfunction

  // Fewest macros win, then the shallowest read mux, then the smallest placed area.
  function automatic tiling_t choose_tiling(bit two_port, int unsigned depth, int unsigned width);
    tiling_t best;
    longint unsigned best_area;
    int unsigned count;
    best = tiling_of(two_port, 0, depth, width);
    best_area = '1;
    count = two_port ? NumTwoPort : NumOnePort;
    for (int unsigned index = 0; index < count; index++) begin
      tiling_t tiling;
      macro_t shape;
      longint unsigned area;
      longint unsigned macros;
      longint unsigned best_macros;
      tiling = tiling_of(two_port, index, depth, width);
      shape = macro_of(two_port, index);
      macros = 64'(tiling.rows) * 64'(tiling.columns);
      best_macros = 64'(best.rows) * 64'(best.columns);
      area = macros * 64'(shape.x_size + 2 * Halo) * 64'(shape.y_size + 2 * Halo);
      if (macros < best_macros || (macros == best_macros && tiling.rows < best.rows) ||
          (macros == best_macros && tiling.rows == best.rows && area < best_area)) begin
        best = tiling;
        best_area = area;
      end
    end
    return best;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bit use_macros(int unsigned depth, int unsigned width);
    return MacrosEnabled && depth * width > MaxFlopBits;
  endfunction

endpackage
