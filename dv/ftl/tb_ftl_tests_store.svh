  // Map store and durability tests

  task automatic run_store_test(input string name);
    case (name)
      default:            run_ops_test(name);
    endcase
  endtask
