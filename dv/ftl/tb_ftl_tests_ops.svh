  // Firmware operation tests

  task automatic run_ops_test(input string name);
    case (name)
      default:            fail($sformatf("unknown test %s", name));
    endcase
  endtask
