// Behavioural models of the ASAP7 RVT sequential cells, used in place of the platform's
// asap7sc7p5t_SEQ_RVT model in Verilator builds only. Verilator 5.052 evaluates the table
// primitives of that model as if they were combinational, so a chain of DFFASRHQNx1 cells passes
// data through several stages in one clock edge. Icarus runs the platform's model, and
// make gates-cells compares the two there.

// async set and reset
module DFFASRHQNx1_ASAP7_75t_R (
    output QN,
    input D,
    input RESETN,
    input SETN,
    input CLK
);
  // Set wins over reset at the output, while the stored value gives reset the priority, so that
  // releasing set under reset leaves the cell reset. The block wakes on entering set without
  // reset rather than on a release of SETN or RESETN, because a release cannot be told from a
  // clock edge without a record of the last pin values, and such a record starts random.
  reg  clocked;
  wire set_only = RESETN & !SETN;

  always @(posedge CLK or negedge RESETN or posedge set_only) begin
    if (!RESETN) clocked <= 1'b1;
    else if (!SETN) clocked <= 1'b0;
    else clocked <= !D;
  end

  assign QN = !SETN ? 1'b0 : !RESETN ? 1'b1 : clocked;
endmodule

// rising edge
module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(posedge CLK) QN <= !D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(posedge CLK) QN <= !D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(posedge CLK) QN <= !D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @(posedge CLK) Q <= D;
endmodule

// falling edge
module DFFLQNx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(negedge CLK) QN <= !D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(negedge CLK) QN <= !D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(negedge CLK) QN <= !D;
endmodule

module DFFLQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @(negedge CLK) Q <= D;
endmodule

// latches
module DHLx1_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always_latch if (CLK) Q = D;
endmodule

module DHLx2_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always_latch if (CLK) Q = D;
endmodule

module DHLx3_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always_latch if (CLK) Q = D;
endmodule

module DLLx1_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always_latch if (!CLK) Q = D;
endmodule

module DLLx2_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always_latch if (!CLK) Q = D;
endmodule

module DLLx3_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always_latch if (!CLK) Q = D;
endmodule

// clock gates
module ICGx1_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);
  reg enable;
  always_latch if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx2_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);
  reg enable;
  always_latch if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx2p67DC_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);
  reg enable;
  always_latch if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx3_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);
  reg enable;
  always_latch if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx4DC_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);
  reg enable;
  always_latch if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx4_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);
  reg enable;
  always_latch if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx5_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);
  reg enable;
  always_latch if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx5p33DC_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);
  reg enable;
  always_latch if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx6p67DC_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);
  reg enable;
  always_latch if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx8DC_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);
  reg enable;
  always_latch if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule

// scan flops
module SDFHx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input SE,
    input SI,
    input CLK
);
  always @(posedge CLK) QN <= !(SE ? SI : D);
endmodule

module SDFHx2_ASAP7_75t_R (
    output reg QN,
    input D,
    input SE,
    input SI,
    input CLK
);
  always @(posedge CLK) QN <= !(SE ? SI : D);
endmodule

module SDFHx3_ASAP7_75t_R (
    output reg QN,
    input D,
    input SE,
    input SI,
    input CLK
);
  always @(posedge CLK) QN <= !(SE ? SI : D);
endmodule

module SDFHx4_ASAP7_75t_R (
    output reg QN,
    input D,
    input SE,
    input SI,
    input CLK
);
  always @(posedge CLK) QN <= !(SE ? SI : D);
endmodule

module SDFLx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input SE,
    input SI,
    input CLK
);
  always @(negedge CLK) QN <= !(SE ? SI : D);
endmodule

module SDFLx2_ASAP7_75t_R (
    output reg QN,
    input D,
    input SE,
    input SI,
    input CLK
);
  always @(negedge CLK) QN <= !(SE ? SI : D);
endmodule

module SDFLx3_ASAP7_75t_R (
    output reg QN,
    input D,
    input SE,
    input SI,
    input CLK
);
  always @(negedge CLK) QN <= !(SE ? SI : D);
endmodule

module SDFLx4_ASAP7_75t_R (
    output reg QN,
    input D,
    input SE,
    input SI,
    input CLK
);
  always @(negedge CLK) QN <= !(SE ? SI : D);
endmodule
