function automatic fy_test fy_make_reset_test(string name, fy_tb_env env);
  case (name)
    default: return fy_make_feature_test(name, env);
  endcase
endfunction
