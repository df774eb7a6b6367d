function automatic fy_test fy_make_feature_test(string name, fy_tb_env env);
  case (name)
    default: return fy_make_p3rt_test(name, env);
  endcase
endfunction
