  // Repair tests

  task automatic run_repair_test(input string name);
    case (name)
      default:            run_store_test(name);
    endcase
  endtask
