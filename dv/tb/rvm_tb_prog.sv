// warp program, a list of items
class rvm_tb_prog;
  rvm_tb_op items[$];

  function void add(rvm_tb_op o);
    items.push_back(o);
  endfunction

  virtual function rvm_tb_op next(rvm_tb_env env, int sm, int warp, int outstanding,
                                  longint unsigned now);
    while (items.size() > 0) begin
      rvm_tb_op it = items[0];
      case (it.kind)
        ITEM_REQ: begin
          void'(items.pop_front());
          return it;
        end
        ITEM_DRAIN: begin
          if (outstanding != 0) return null;
          void'(items.pop_front());
        end
        ITEM_DELAY: begin
          if (it.until_cycle == 0) it.until_cycle = now + it.arg;
          if (now < it.until_cycle) return null;
          void'(items.pop_front());
        end
        ITEM_WAIT_FLAG: begin
          if (!env.flag_set(int'(it.arg))) return null;
          void'(items.pop_front());
        end
        ITEM_SET_FLAG: begin
          env.set_flag(int'(it.arg));
          void'(items.pop_front());
        end
        default: void'(items.pop_front());
      endcase
    end
    return null;
  endfunction

  virtual function void complete(rvm_tb_env env, rvm_tb_op op);
  endfunction

  virtual function bit finished();
    return items.size() == 0;
  endfunction
endclass
