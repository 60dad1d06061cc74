// =============================================================================
// vgm_ram_asap7_pkg.sv : ASAP7 macro table and macro choice
// =============================================================================
package vgm_ram_asap7_pkg;

  // ---------------------------------------------------------------------------
  // Macro table
  // ---------------------------------------------------------------------------
  // Arrays up to the flow's memory limit stay in flops. Larger ones take the
  // macro with the smallest placed footprint (LEF outline plus the placement
  // halo), listed largest first so that ties go to fewer macros.
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned HALO_NM = 2000;
  localparam int unsigned MACRO_1P_NUM = 15;
  localparam int unsigned MACRO_1R1W_NUM = 3;

  typedef struct packed {
    logic [31:0] depth;
    logic [31:0] width;
    logic [31:0] x_nm;
    logic [31:0] y_nm;
  } macro_t;

  // One-port macros, selection index as in the one-port wrapper
  localparam macro_t MACROS_1P[MACRO_1P_NUM] = '{
      '{depth: 2048, width: 39, x_nm: 20330, y_nm: 166600},  // fakeram7_2048x39
      '{depth: 256, width: 256, x_nm: 33250, y_nm: 84000},  // fakeram7_256x256
      '{depth: 64, width: 256, x_nm: 33250, y_nm: 46800},  // fakeram7_64x256
      '{depth: 256, width: 128, x_nm: 16720, y_nm: 84000},  // fakeram_256x128
      '{depth: 256, width: 64, x_nm: 16720, y_nm: 42000},  // fakeram_256x64
      '{depth: 128, width: 64, x_nm: 16720, y_nm: 21600},  // fakeram7_128x64
      '{depth: 256, width: 34, x_nm: 8930, y_nm: 42000},  // fakeram7_256x34
      '{depth: 256, width: 32, x_nm: 8360, y_nm: 42000},  // fakeram7_256x32
      '{depth: 512, width: 8, x_nm: 4180, y_nm: 42000},  // fakeram_512x8
      '{depth: 32, width: 46, x_nm: 6080, y_nm: 11200},  // fakeram_32x46
      '{depth: 64, width: 28, x_nm: 14630, y_nm: 6000},  // fakeram7_64x28
      '{depth: 64, width: 25, x_nm: 13110, y_nm: 6000},  // fakeram7_64x25
      '{depth: 64, width: 22, x_nm: 5890, y_nm: 11200},  // fakeram_64x22
      '{depth: 64, width: 21, x_nm: 5510, y_nm: 11200},  // fakeram7_64x21
      '{depth: 64, width: 20, x_nm: 5320, y_nm: 11200}  // fakeram_64x20
  };

  // Register-file macros for the one-read one-write wrapper
  localparam macro_t MACROS_1R1W[MACRO_1R1W_NUM] = '{
      '{depth: 128, width: 64, x_nm: 8360, y_nm: 33600},  // fakeregfile_128x64
      '{depth: 64, width: 64, x_nm: 8360, y_nm: 28000},  // fakeregfile_64x64
      '{depth: 32, width: 46, x_nm: 6080, y_nm: 16800}  // fakeregfile_32x46
  };

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  function automatic int unsigned ceil_div(input int unsigned num, input int unsigned den);
    return (num + den - 1) / den;
  endfunction

  function automatic macro_t macro_entry(input bit two_port, input int unsigned index);
    return two_port ? MACROS_1R1W[index] : MACROS_1P[index];
  endfunction

  // Index of the macro with the smallest placed area for a depth x width array
  function automatic int unsigned macro_pick(input int unsigned depth, input int unsigned width,
                                             input bit two_port);
    longint unsigned best_cost;
    longint unsigned cost;
    int unsigned     best;
    int unsigned     count;
    macro_t          macro;
    best      = 0;
    best_cost = '1;
    count     = two_port ? MACRO_1R1W_NUM : MACRO_1P_NUM;
    for (int unsigned i = 0; i < count; i++) begin
      macro = macro_entry(two_port, i);
      cost = longint'(ceil_div(depth, macro.depth)) * longint'(ceil_div(width, macro.width)) *
          (longint'(macro.x_nm) + 2 * HALO_NM) * (longint'(macro.y_nm) + 2 * HALO_NM);
      if (cost < best_cost) begin
        best_cost = cost;
        best      = i;
      end
    end
    return best;
  endfunction

endpackage
