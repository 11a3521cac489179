// Observation points of the testbench, held in the gate-level netlist. Synthesis keeps
// gm_gate_observe as a black box, so each net that it reads stays under its own name.
module gm_gate_observe #(
    parameter integer W = 1
) (
    input [W-1:0] value
);
endmodule
