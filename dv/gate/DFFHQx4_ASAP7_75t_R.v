// The table model of this cell updates its output in the active region of
// a Verilator model, so rtl flops on the same edge would read the new value.
// This model of the same function updates with the rtl flops instead.
module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_ff @(posedge CLK) Q <= D;

endmodule
