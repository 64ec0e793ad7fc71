// APB4 master
class rvm_tb_apb;
  rvm_tb_env env;
  bit psel;
  bit penable;
  bit pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;

  bit pready_in;
  logic [31:0] prdata_in;
  bit pslverr_in;

  bit pending;
  bit done;
  logic [31:0] rdata;
  bit slverr;

  function new(rvm_tb_env env);
    this.env = env;
  endfunction

  function void reset();
    psel = 0;
    penable = 0;
    pending = 0;
    done = 0;
  endfunction

  function void start(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    pending = 1;
    done = 0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
  endfunction

  function void drive();
    if (psel && !penable) penable = 1;
    else if (!psel && pending) begin
      psel = 1;
      penable = 0;
    end
  endfunction

  function void sample ();
    if (psel && penable && pready_in) begin
      rdata = prdata_in;
      slverr = pslverr_in;
      done = 1;
      pending = 0;
      psel = 0;
      penable = 0;
    end
  endfunction
endclass
