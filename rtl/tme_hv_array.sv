// Reference pixel array, 32x32 truncated samples indexed [row][column]
module tme_hv_array
  import tme_pkg::*;
#(
    localparam int unsigned Dim = QuarterSize
) (
    input logic clk_i,

    // At most one shift per cycle. Up takes new rows at the bottom, left takes
    // new columns at the right and right takes them at the left. With two_i
    // set, a is the first new line and b the second (bottom or right-most for
    // up and left, column 1 for right).
    input logic                          shift_up_i,
    input logic                          shift_left_i,
    input logic                          shift_right_i,
    input logic                          two_i,
    input logic [Dim-1:0][TruncBits-1:0] line_a_i,
    input logic [Dim-1:0][TruncBits-1:0] line_b_i,

    output logic [Dim-1:0][Dim-1:0][TruncBits-1:0] array_o
);

  logic [Dim-1:0][Dim-1:0][TruncBits-1:0] array_q;

  always_ff @(posedge clk_i) begin
    if (shift_up_i) begin
      for (int row = 0; row < Dim; row++) begin
        if (two_i) begin
          if (row < Dim - 2) array_q[row] <= array_q[row+2];
          else if (row == Dim - 2) array_q[row] <= line_a_i;
          else array_q[row] <= line_b_i;
        end else begin
          if (row < Dim - 1) array_q[row] <= array_q[row+1];
          else array_q[row] <= line_a_i;
        end
      end
    end else if (shift_left_i) begin
      for (int row = 0; row < Dim; row++) begin
        for (int col = 0; col < Dim; col++) begin
          if (two_i) begin
            if (col < Dim - 2) array_q[row][col] <= array_q[row][col+2];
            else if (col == Dim - 2) array_q[row][col] <= line_a_i[row];
            else array_q[row][col] <= line_b_i[row];
          end else begin
            if (col < Dim - 1) array_q[row][col] <= array_q[row][col+1];
            else array_q[row][col] <= line_a_i[row];
          end
        end
      end
    end else if (shift_right_i) begin
      for (int row = 0; row < Dim; row++) begin
        for (int col = 0; col < Dim; col++) begin
          if (two_i) begin
            if (col >= 2) array_q[row][col] <= array_q[row][col-2];
            else if (col == 0) array_q[row][col] <= line_a_i[row];
            else array_q[row][col] <= line_b_i[row];
          end else begin
            if (col >= 1) array_q[row][col] <= array_q[row][col-1];
            else array_q[row][col] <= line_a_i[row];
          end
        end
      end
    end
  end

  assign array_o = array_q;

  // Checks
  a_one_shift :
  assert property (@(posedge clk_i) $onehot0({shift_up_i, shift_left_i, shift_right_i}))
  else $error("tme_hv_array: more than one shift in a cycle");

endmodule
