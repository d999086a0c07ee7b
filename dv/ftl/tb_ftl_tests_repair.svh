  // Repair tests

  task automatic run_repair_test(input string name);
    case (name)
      default:            run_ops_test(name);
    endcase
  endtask
