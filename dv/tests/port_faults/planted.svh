  // planted fault selection
  string           planted_name = "";
  int              planted_index = 0;
  longint unsigned planted_from = 0;
  longint unsigned planted_cycle = 0;
  time             planted_edge = 0;
  time             planted_period = 0;
  bit              planted_here = 1'b0;
  logic            planted_end = 1'b0;
  logic            planted_armed;
  logic            planted_change;

  // The instance index is the first generate index in the instance path (the sm or the port),
  // and 0 where there is none.
  function automatic int planted_instance(string path);
    for (int i = 0; i < path.len(); i++) begin
      if (path[i] == "[") return path.substr(i + 1, path.len() - 1).atoi();
    end
    return 0;
  endfunction

  initial begin
    void'($value$plusargs("planted_fault=%s", planted_name));
    void'($value$plusargs("port_fault_index=%d", planted_index));
    void'($value$plusargs("port_fault_cycle=%d", planted_from));
    planted_here = planted_name != "" && planted_instance($sformatf("%m")) == planted_index;
    planted_select();
  end

  always @(posedge clk) begin
    planted_period <= $time - planted_edge;
    planted_edge   <= $time;
    planted_cycle  <= planted_cycle + 1;
  end

  assign planted_armed = planted_here && planted_cycle >= planted_from && !planted_end;

  // The report names the falling edge before the rising edge that samples the changed output, as
  // the testbench does for the faults of the inputs. It is made once the inputs that the testbench
  // drives at that falling edge have settled.
  bit planted_reported = 1'b0;

  always @(negedge clk) begin
    time fall;
    fall = $time;
    #1;
    if (planted_armed && planted_change && !planted_reported) begin
      $display("planted fault %s on %0d at time %0t, cycle %0d, clock period %0t", planted_name,
               planted_index, fall, planted_cycle, planted_period);
      planted_reported = 1'b1;
    end
  end
