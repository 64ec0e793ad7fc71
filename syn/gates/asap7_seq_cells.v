// Behavioural models of the ASAP7 RVT sequential cells, used in place of the platform's
// asap7sc7p5t_SEQ_RVT model in Verilator builds only. Verilator 5.052 evaluates the table
// primitives of that model as if they were combinational, so a chain of DFFASRHQNx1 cells passes
// data through several stages in one clock edge. Icarus runs the platform's model, and
// make gates-cells compares the two there.

// async set and reset
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input RESETN,
    input SETN,
    input CLK
);
  // Set wins over reset. Releasing set while reset is held must reset the cell, so the block also
  // wakes on the rising edge of SETN, and it tells that edge from a clock edge by SETN's value at
  // its last run.
  reg setn_seen;

  always @(posedge CLK or negedge RESETN or negedge SETN or posedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else if (setn_seen) QN <= !D;
    setn_seen = SETN;
  end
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
  always @(CLK or D) if (CLK) Q <= D;
endmodule

module DHLx2_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @(CLK or D) if (CLK) Q <= D;
endmodule

module DHLx3_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @(CLK or D) if (CLK) Q <= D;
endmodule

module DLLx1_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @(CLK or D) if (!CLK) Q <= D;
endmodule

module DLLx2_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @(CLK or D) if (!CLK) Q <= D;
endmodule

module DLLx3_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @(CLK or D) if (!CLK) Q <= D;
endmodule

// clock gates
module ICGx1_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);
  reg enable;
  always @(CLK or ENA or SE) if (!CLK) enable <= ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx2_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);
  reg enable;
  always @(CLK or ENA or SE) if (!CLK) enable <= ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx2p67DC_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);
  reg enable;
  always @(CLK or ENA or SE) if (!CLK) enable <= ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx3_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);
  reg enable;
  always @(CLK or ENA or SE) if (!CLK) enable <= ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx4DC_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);
  reg enable;
  always @(CLK or ENA or SE) if (!CLK) enable <= ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx4_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);
  reg enable;
  always @(CLK or ENA or SE) if (!CLK) enable <= ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx5_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);
  reg enable;
  always @(CLK or ENA or SE) if (!CLK) enable <= ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx5p33DC_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);
  reg enable;
  always @(CLK or ENA or SE) if (!CLK) enable <= ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx6p67DC_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);
  reg enable;
  always @(CLK or ENA or SE) if (!CLK) enable <= ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx8DC_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);
  reg enable;
  always @(CLK or ENA or SE) if (!CLK) enable <= ENA | SE;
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
