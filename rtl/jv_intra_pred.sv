`include "jv_assert.svh"

module jv_intra_pred
  import jv_pkg::*;
  import jv_intra_pkg::*;
(
    input  logic                         valid_i,
    input  jv_intra_mode_e               mode_i,
    input  jv_neighbors_t                neighbors_i,
    input  logic           [  PIX_W-1:0] dc_i,
    input  logic           [ROW_Y_W-1:0] y_i,
    output jv_row_t                      row_o
);

  logic [PIX_W-1:0] left;

  assign left = neighbors_i.left[y_i];

  always_comb begin
    for (int x = 0; x < BLOCK_ROWS; x++) begin
      logic [INV_W:0] gradient;
      gradient = (INV_W + 1)'(left) + (INV_W + 1)'(neighbors_i.above[x]) -
          (INV_W + 1)'(neighbors_i.corner);
      unique case (mode_i)
        IM_HORIZONTAL: row_o[x] = left;
        IM_VERTICAL:   row_o[x] = neighbors_i.above[x];
        IM_GRADIENT:   row_o[x] = clip_pixel(gradient);
        default:       row_o[x] = dc_i;
      endcase
    end
  end

  // a mode is only asked for when its neighbors exist
  `JV_ASSERT_COMB(left_needed_a,
                  !valid_i || neighbors_i.has_left || mode_i inside {IM_DC, IM_VERTICAL})
  `JV_ASSERT_COMB(above_needed_a,
                  !valid_i || neighbors_i.has_above || mode_i inside {IM_DC, IM_HORIZONTAL})

endmodule
