// Bitwise cells in slices

// Split every bitwise cell wider than SliceW into cells of at most SliceW bits. The cells and
// their bit connections stay the same, so the checks see the same netlist. Yosys's check pass
// costs the square of a cell's width, and one wide array write costs it minutes.

(* techmap_celltype = "$mux" *)
module nsp_elab_slice_mux (A, B, S, Y);
  parameter WIDTH = 1;
  localparam SliceW = 64;

  input [WIDTH-1:0] A;
  input [WIDTH-1:0] B;
  input S;
  output [WIDTH-1:0] Y;

  wire _TECHMAP_FAIL_ = WIDTH <= SliceW;

  genvar i;
  generate
    for (i = 0; i < WIDTH; i = i + SliceW) begin : slice
      localparam Width = WIDTH - i < SliceW ? WIDTH - i : SliceW;
      \$mux #(.WIDTH(Width)) cell (.A(A[i+:Width]), .B(B[i+:Width]), .S(S), .Y(Y[i+:Width]));
    end
  endgenerate
endmodule

(* techmap_celltype = "$bwmux" *)
module nsp_elab_slice_bwmux (A, B, S, Y);
  parameter WIDTH = 1;
  localparam SliceW = 64;

  input [WIDTH-1:0] A;
  input [WIDTH-1:0] B;
  input [WIDTH-1:0] S;
  output [WIDTH-1:0] Y;

  wire _TECHMAP_FAIL_ = WIDTH <= SliceW;

  genvar i;
  generate
    for (i = 0; i < WIDTH; i = i + SliceW) begin : slice
      localparam Width = WIDTH - i < SliceW ? WIDTH - i : SliceW;
      \$bwmux #(.WIDTH(Width)) cell (
          .A(A[i+:Width]), .B(B[i+:Width]), .S(S[i+:Width]), .Y(Y[i+:Width])
      );
    end
  endgenerate
endmodule

(* techmap_celltype = "$and $or $xor $xnor" *)
module nsp_elab_slice_logic (A, B, Y);
  parameter A_SIGNED = 0;
  parameter B_SIGNED = 0;
  parameter A_WIDTH = 1;
  parameter B_WIDTH = 1;
  parameter Y_WIDTH = 1;
  parameter _TECHMAP_CELLTYPE_ = "";
  localparam SliceW = 64;

  input [A_WIDTH-1:0] A;
  input [B_WIDTH-1:0] B;
  output [Y_WIDTH-1:0] Y;

  // Keep cells whose operands are extended, where a slice would change the meaning
  wire _TECHMAP_FAIL_ = Y_WIDTH <= SliceW || A_WIDTH != Y_WIDTH || B_WIDTH != Y_WIDTH;

  genvar i;
  generate
    for (i = 0; i < Y_WIDTH; i = i + SliceW) begin : slice
      localparam Width = Y_WIDTH - i < SliceW ? Y_WIDTH - i : SliceW;
      if (_TECHMAP_CELLTYPE_ == "$and") begin : and_cell
        \$and #(
            .A_SIGNED(0), .B_SIGNED(0), .A_WIDTH(Width), .B_WIDTH(Width), .Y_WIDTH(Width)
        ) cell (
            .A(A[i+:Width]), .B(B[i+:Width]), .Y(Y[i+:Width])
        );
      end else if (_TECHMAP_CELLTYPE_ == "$or") begin : or_cell
        \$or #(
            .A_SIGNED(0), .B_SIGNED(0), .A_WIDTH(Width), .B_WIDTH(Width), .Y_WIDTH(Width)
        ) cell (
            .A(A[i+:Width]), .B(B[i+:Width]), .Y(Y[i+:Width])
        );
      end else if (_TECHMAP_CELLTYPE_ == "$xor") begin : xor_cell
        \$xor #(
            .A_SIGNED(0), .B_SIGNED(0), .A_WIDTH(Width), .B_WIDTH(Width), .Y_WIDTH(Width)
        ) cell (
            .A(A[i+:Width]), .B(B[i+:Width]), .Y(Y[i+:Width])
        );
      end else begin : xnor_cell
        \$xnor #(
            .A_SIGNED(0), .B_SIGNED(0), .A_WIDTH(Width), .B_WIDTH(Width), .Y_WIDTH(Width)
        ) cell (
            .A(A[i+:Width]), .B(B[i+:Width]), .Y(Y[i+:Width])
        );
      end
    end
  endgenerate
endmodule

(* techmap_celltype = "$not" *)
module nsp_elab_slice_not (A, Y);
  parameter A_SIGNED = 0;
  parameter A_WIDTH = 1;
  parameter Y_WIDTH = 1;
  localparam SliceW = 64;

  input [A_WIDTH-1:0] A;
  output [Y_WIDTH-1:0] Y;

  wire _TECHMAP_FAIL_ = Y_WIDTH <= SliceW || A_WIDTH != Y_WIDTH;

  genvar i;
  generate
    for (i = 0; i < Y_WIDTH; i = i + SliceW) begin : slice
      localparam Width = Y_WIDTH - i < SliceW ? Y_WIDTH - i : SliceW;
      \$not #(
          .A_SIGNED(0), .A_WIDTH(Width), .Y_WIDTH(Width)
      ) cell (
          .A(A[i+:Width]), .Y(Y[i+:Width])
      );
    end
  endgenerate
endmodule
