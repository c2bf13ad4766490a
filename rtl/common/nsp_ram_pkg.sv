// RAM macro table

package nsp_ram_pkg;

  // Arrays up to this many bits stay in flops
  localparam int unsigned FlopLimit = 4096;

  typedef longint unsigned cost_t;

  typedef enum int unsigned {
    MacroRam2048x39,
    MacroRam256x256,
    MacroRam64x256,
    MacroRam256x32,
    MacroRam128x64,
    MacroRegfile128x64,
    MacroRegfile64x64,
    MacroRegfile32x46
  } macro_e;

  localparam int unsigned NumMacros = 8;

  typedef struct packed {
    cost_t depth;
    cost_t width;
    cost_t size_x;
    cost_t size_y;
    logic  two_port;
  } macro_t;

  // ASAP7 fakeram7 and fakeregfile macros, outlines in units of 10 nm
  localparam macro_t Macros[NumMacros] = '{
      '{depth: 2048, width: 39, size_x: 2033, size_y: 16660, two_port: 1'b0},
      '{depth: 256, width: 256, size_x: 3325, size_y: 8400, two_port: 1'b0},
      '{depth: 64, width: 256, size_x: 3325, size_y: 4680, two_port: 1'b0},
      '{depth: 256, width: 32, size_x: 836, size_y: 4200, two_port: 1'b0},
      '{depth: 128, width: 64, size_x: 1672, size_y: 2160, two_port: 1'b0},
      '{depth: 128, width: 64, size_x: 836, size_y: 3360, two_port: 1'b1},
      '{depth: 64, width: 64, size_x: 836, size_y: 2800, two_port: 1'b1},
      '{depth: 32, width: 46, size_x: 608, size_y: 1680, two_port: 1'b1}
  };

  // Placement halo around every macro, 2 um
  localparam cost_t Halo = 400;

  // Pick the macro of the given port kind whose tiling covers the array in the least area
  function automatic macro_e pick_macro(int unsigned width, int unsigned depth, logic two_port);
    cost_t  best_cost;
    cost_t  cost;
    macro_e best;
    best = two_port ? MacroRegfile128x64 : MacroRam2048x39;
    best_cost = '1;
    for (int unsigned kind = 0; kind < NumMacros; kind++) begin
      if (Macros[kind].two_port == two_port) begin
        cost = ((cost_t'(width) + Macros[kind].width - 1) / Macros[kind].width)
            * ((cost_t'(depth) + Macros[kind].depth - 1) / Macros[kind].depth)
            * (Macros[kind].size_x + Halo) * (Macros[kind].size_y + Halo);
        if (cost < best_cost) begin
          best_cost = cost;
          best = macro_e'(kind);
        end
      end
    end
    return best;
  endfunction

endpackage
