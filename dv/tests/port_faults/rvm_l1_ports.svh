  // ready of the sm port, before the planted fault
  logic planted_sm_req_ready;

  bit fault_req_ready_reset;

  function automatic void planted_select();
    fault_req_ready_reset = planted_name == "sm_req_ready_reset";
  endfunction

  always_comb begin
    sm_req_ready = planted_sm_req_ready;
    if (planted_armed && fault_req_ready_reset && !rst_n) sm_req_ready = 1'b1;
  end

  assign planted_change = fault_req_ready_reset && !rst_n;

  always @(posedge clk) begin
    if (planted_armed && planted_change) planted_end <= 1'b1;
  end
