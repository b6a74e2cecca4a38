// Signed saturation

module hmd_chol_sat #(
    parameter IN_W  = 32,
    parameter OUT_W = 24
) (
    input  wire [ IN_W-1:0] value,
    output wire [OUT_W-1:0] result
);

  wire in_range;

  assign in_range = (value[IN_W-1:OUT_W-1] == {(IN_W - OUT_W + 1) {1'b0}})
      || (value[IN_W-1:OUT_W-1] == {(IN_W - OUT_W + 1) {1'b1}});

  assign result = in_range ? value[OUT_W-1:0] : {value[IN_W-1], {(OUT_W - 1) {!value[IN_W-1]}}};

endmodule
