// Port view of the ASAP7 clock gate for the proofs, which replace each
// instance by a clock enable on the flops it drives (see ungate.py)
(* blackbox *)
module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
endmodule
