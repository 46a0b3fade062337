// Macro tiling choice of the RAM wrappers
package mts_ram_pkg;

  typedef struct packed {
    int depth;
    int width;
  } macro_shape_t;

  localparam int MaxMacros = 9;

  typedef macro_shape_t macro_table_t[MaxMacros];

  // Every macro is charged 4,096 bits on top of its own for periphery, halo and pins, so a RAM
  // is not scattered over many small macros to save a few percent.
  localparam int MacroOverhead = 4096;

  function automatic int tiling_cost(input int depth, input int width, input macro_shape_t shape);
    int rows = (depth + shape.depth - 1) / shape.depth;
    int columns = (width + shape.width - 1) / shape.width;
    return rows * columns * (shape.depth * shape.width + MacroOverhead);
  endfunction

  // Index of the macro that tiles a depth by width array with the fewest bits, among the first
  // count entries of the table, the first of equals winning
  function automatic int best_macro(input int depth, input int width, input int count,
                                    input macro_table_t macros);
    int best = 0;
    for (int kind = 1; kind < count; kind++) begin
      if (tiling_cost(depth, width, macros[kind]) < tiling_cost(depth, width, macros[best])) begin
        best = kind;
      end
    end
    return best;
  endfunction

endpackage
