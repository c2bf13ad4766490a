// Leading-zero counter

module nsp_lzc #(
    parameter  int unsigned Width  = 32,
    localparam int unsigned CountW = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [ Width-1:0] data_i,
    output logic [CountW-1:0] count_o,
    output logic              zero_o
);

  // Count zeros above the highest set bit
  always_comb begin
    count_o = '0;
    for (int unsigned index = 0; index < Width; index++) begin
      if (data_i[index]) begin
        count_o = CountW'(Width - 1 - index);
      end
    end
  end

  assign zero_o = (data_i == '0);

endmodule
