// ASAP7 flop cell ports, with asynchronous set and reset

module DFFASRHQNx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    output logic QN
);
endmodule
