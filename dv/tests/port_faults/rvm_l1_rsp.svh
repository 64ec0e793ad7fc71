  // outputs of the response logic, before the planted faults
  logic    planted_rsp_valid;
  sm_rsp_t planted_rsp;

  bit fault_rsp_held;
  bit fault_rsp_empty;
  bit fault_rsp_fence_error;
  bit fault_rsp_valid_reset;

  function automatic void planted_select();
    fault_rsp_held        = planted_name == "sm_rsp_held";
    fault_rsp_empty       = planted_name == "sm_rsp_empty";
    fault_rsp_fence_error = planted_name == "sm_rsp_fence_error";
    fault_rsp_valid_reset = planted_name == "sm_rsp_valid_reset";
  endfunction

  logic seen_rsp_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_rsp_held <= 1'b0;
    else seen_rsp_held <= rsp_valid && !rsp_ready;
  end

  always_comb begin
    rsp_valid = planted_rsp_valid;
    rsp       = planted_rsp;
    if (planted_armed) begin
      if (fault_rsp_held && seen_rsp_held) rsp.tag[0] = !planted_rsp.tag[0];
      if (fault_rsp_empty && rst_n && !planted_rsp_valid) begin
        rsp_valid = 1'b1;
        rsp       = '0;
      end
      if (fault_rsp_fence_error && rst_n && planted_rsp_valid && planted_rsp.fence_done == '0) begin
        rsp.fence_error[0] = 1'b1;
      end
      if (fault_rsp_valid_reset && !rst_n) rsp_valid = 1'b1;
    end
  end

  assign planted_change = (fault_rsp_held && seen_rsp_held) ||
      (fault_rsp_empty && rst_n && !planted_rsp_valid) ||
      (fault_rsp_fence_error && rst_n && planted_rsp_valid && planted_rsp.fence_done == '0) ||
      (fault_rsp_valid_reset && !rst_n);

  always @(posedge clk) begin
    if (planted_armed && planted_change) planted_end <= 1'b1;
  end
