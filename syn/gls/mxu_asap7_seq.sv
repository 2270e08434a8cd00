// flops of the ASAP7 cell library for Verilator, which cannot run the library's sequential
// primitives; QN outputs are inverted as in the library, and set wins over reset
module DFFHQNx1_ASAP7_75t_R (
  output logic QN,
  input  logic D,
  input  logic CLK
);

  always_ff @(posedge CLK) begin
    QN <= !D;
  end

endmodule

module DFFHQx4_ASAP7_75t_R (
  output logic Q,
  input  logic D,
  input  logic CLK
);

  always_ff @(posedge CLK) begin
    Q <= D;
  end

endmodule

module DFFASRHQNx1_ASAP7_75t_R (
  output logic QN,
  input  logic D,
  input  logic RESETN,
  input  logic SETN,
  input  logic CLK
);

  always_ff @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= !D;
    end
  end

endmodule
