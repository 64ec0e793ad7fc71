// shared state of the spin-lock test
class rvm_tb_lock_state;
  int holder = -1;
  int unsigned completed;
  int unsigned failed_cas;
endclass
