// Top-level cases beyond those of tb_top.sv, included inside module tb_top

task automatic run_case();
  case (test_name)
    default: begin
      fail($sformatf("no test named %s", test_name));
      finish_test(0);
    end
  endcase
endtask
