  // outputs of the register file, before the planted faults
  logic        planted_pready;
  logic [31:0] planted_prdata;
  logic        planted_pslverr;
  logic        planted_irq;

  bit fault_pready;
  bit fault_prdata;
  bit fault_pslverr_reset;
  bit fault_irq_reset;

  function automatic void planted_select();
    fault_pready        = planted_name == "apb_pready";
    fault_prdata        = planted_name == "apb_prdata";
    fault_pslverr_reset = planted_name == "apb_pslverr_reset";
    fault_irq_reset     = planted_name == "irq_reset";
  endfunction

  always_comb begin
    pready  = planted_pready;
    prdata  = planted_prdata;
    pslverr = planted_pslverr;
    irq     = planted_irq;
    if (planted_armed) begin
      if (fault_pready && rst_n) pready = 1'b0;
      if (fault_prdata && psel && penable && pwrite) prdata = 32'h1;
      if (fault_pslverr_reset && !rst_n) pslverr = 1'b1;
      if (fault_irq_reset && !rst_n) irq = 1'b1;
    end
  end

  assign planted_change = (fault_pready && rst_n) || (fault_prdata && psel && penable && pwrite) ||
      (fault_pslverr_reset && !rst_n) || (fault_irq_reset && !rst_n);

  always @(posedge clk) begin
    if (planted_armed && planted_change) planted_end <= 1'b1;
  end
