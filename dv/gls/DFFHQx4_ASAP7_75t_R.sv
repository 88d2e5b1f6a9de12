// The sequential primitive of the cell library is evaluated with blocking
// semantics in Verilator, so flops in series shift through in one edge. This
// view updates with a nonblocking assignment instead.
module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_ff @(posedge CLK) Q <= D;

endmodule
