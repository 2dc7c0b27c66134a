// Key result deadline edges and constant-time counts beside abandoned packets

class slx_tb_key_out_edge_tests extends slx_tb_key_race_tests;

  function new(slx_tb_env env, virtual slx_tb_ctl_if ctl, int unsigned seed);
    super.new(env, ctl, seed);
  endfunction

  task run(string name);
    case (name)
      default: slx_tb_error($sformatf("unknown key result test %s", name));
    endcase
    key.finish();
  endtask

endclass
