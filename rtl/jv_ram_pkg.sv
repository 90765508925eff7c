package jv_ram_pkg;

  // arrays up to this size stay in flops
  localparam int unsigned FLOP_BITS = 4096;

  // macro shapes, footprint in square microns including the placement halo
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } shape_t;

  localparam int unsigned NUM_RAM_SHAPES = 15;
  localparam int unsigned NUM_REGFILE_SHAPES = 3;

  // fakeram, one port, in the order of the instance choice in jv_ram_1p
  localparam shape_t RAM_SHAPES[NUM_RAM_SHAPES] = '{
      '{128, 64, 530},
      '{2048, 39, 4151},
      '{256, 256, 3278},
      '{256, 32, 569},
      '{256, 34, 595},
      '{64, 21, 145},
      '{64, 25, 171},
      '{64, 256, 1892},
      '{64, 28, 186},
      '{256, 128, 1823},
      '{256, 64, 953},
      '{32, 46, 153},
      '{512, 8, 376},
      '{64, 20, 142},
      '{64, 22, 150}
  };

  // fakeregfile, one read and one write port, in the order of jv_ram_1r1w
  localparam shape_t REGFILE_SHAPES[NUM_REGFILE_SHAPES] = '{
      '{128, 64, 465},
      '{32, 46, 210},
      '{64, 64, 396}
  };

  // the index is an elaboration-time loop count and both tables are shorter than 16 entries
  // verilator lint_off UNUSEDSIGNAL
  function automatic shape_t shape_of(bit regfile, int unsigned index);
    return regfile ? REGFILE_SHAPES[2'(index)] : RAM_SHAPES[4'(index)];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // area of the tiles that hold a depth x width array
  function automatic int unsigned footprint(shape_t shape, int unsigned depth, int unsigned width);
    return ((depth + shape.depth - 1) / shape.depth) * ((width + shape.width - 1) / shape.width) * shape.area;
  endfunction

  // smallest footprint, the earlier shape on a tie
  function automatic int unsigned best_shape(bit regfile, int unsigned depth, int unsigned width);
    int unsigned count = regfile ? NUM_REGFILE_SHAPES : NUM_RAM_SHAPES;
    int unsigned best = 0;
    for (int unsigned index = 1; index < count; index++) begin
      if (footprint(
              shape_of(regfile, index), depth, width
          ) < footprint(
              shape_of(regfile, best), depth, width
          )) begin
        best = index;
      end
    end
    return best;
  endfunction

endpackage
