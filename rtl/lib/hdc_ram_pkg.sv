// Memory macros of the RAM wrappers and the simulation hooks of their models.

package hdc_ram_pkg;

  // Arrays up to this size are built from flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned width_nm;   // footprint from the macro LEF
    int unsigned height_nm;
  } macro_t;

  // MACRO TABLES
  // The order fixes the index that the wrappers switch on.
  localparam int unsigned SP_MACROS = 9;
  localparam macro_t SP_MACRO[SP_MACROS] = '{
      '{depth: 64, width: 21, width_nm: 5510, height_nm: 11200},  // fakeram7_64x21
      '{depth: 64, width: 25, width_nm: 13110, height_nm: 6000},  // fakeram7_64x25
      '{depth: 64, width: 28, width_nm: 14630, height_nm: 6000},  // fakeram7_64x28
      '{depth: 64, width: 256, width_nm: 33250, height_nm: 46800},  // fakeram7_64x256
      '{depth: 128, width: 64, width_nm: 16720, height_nm: 21600},  // fakeram7_128x64
      '{depth: 256, width: 32, width_nm: 8360, height_nm: 42000},  // fakeram7_256x32
      '{depth: 256, width: 34, width_nm: 8930, height_nm: 42000},  // fakeram7_256x34
      '{depth: 256, width: 256, width_nm: 33250, height_nm: 84000},  // fakeram7_256x256
      '{depth: 2048, width: 39, width_nm: 20330, height_nm: 166600}  // fakeram7_2048x39
  };

  localparam int unsigned RF_MACROS = 3;
  localparam macro_t RF_MACRO[RF_MACROS] = '{
      '{depth: 32, width: 46, width_nm: 6080, height_nm: 16800},  // fakeregfile_32x46
      '{depth: 64, width: 64, width_nm: 8360, height_nm: 28000},  // fakeregfile_64x64
      '{depth: 128, width: 64, width_nm: 8360, height_nm: 33600}  // fakeregfile_128x64
  };

  // MACRO CHOICE
  // Each macro is charged its footprint with a 2 um halo plus 200 um2, so that
  // of two tilings of about the same area the one with fewer macros is taken.
  localparam longint unsigned HALO_NM = 2000;
  localparam longint unsigned MACRO_CHARGE_NM2 = 64'd200_000_000;

  function automatic int unsigned tiles(int unsigned size, int unsigned tile);
    return (size + tile - 1) / tile;
  endfunction

  function automatic longint unsigned tiling_cost(macro_t macro, int unsigned depth,
                                                  int unsigned width);
    longint unsigned count;
    longint unsigned footprint;
    count = longint'(tiles(depth, macro.depth)) * longint'(tiles(width, macro.width));
    footprint = (longint'(macro.width_nm) + 2 * HALO_NM) * (longint'(macro.height_nm) + 2 * HALO_NM);
    return count * (footprint + MACRO_CHARGE_NM2);
  endfunction

  function automatic int unsigned best_sp_macro(int unsigned depth, int unsigned width);
    int best;
    best = 0;
    for (int index = 1; index < int'(SP_MACROS); index++) begin
      if (tiling_cost(
              SP_MACRO[index], depth, width
          ) < tiling_cost(
              SP_MACRO[best], depth, width
          )) begin
        best = index;
      end
    end
    return unsigned'(best);
  endfunction

  function automatic int unsigned best_rf_macro(int unsigned depth, int unsigned width);
    int best;
    best = 0;
    for (int index = 1; index < int'(RF_MACROS); index++) begin
      if (tiling_cost(
              RF_MACRO[index], depth, width
          ) < tiling_cost(
              RF_MACRO[best], depth, width
          )) begin
        best = index;
      end
    end
    return unsigned'(best);
  endfunction

`ifndef SYNTHESIS
  // SIMULATION HOOKS
  import "DPI-C" function int hdc_ram_register(
    input string path,
    input int depth,
    input int width
  );
  import "DPI-C" function int hdc_ram_flip_pending();
  import "DPI-C" function int hdc_ram_flip_take(
    input  int ram,
    output int row,
    output int bit_index
  );
  import "DPI-C" function int unsigned hdc_ram_random_word(
    input int ram,
    input int row,
    input int word
  );
  import "DPI-C" function void hdc_ram_row_read(
    input int ram,
    input int row
  );
`endif

endpackage
