// Top-level tests of traffic patterns and multicast load

class krn_tests_load;
  krn_tests   tests;
  krn_env     env;
  krn_model   model;
  krn_traffic traffic;
  string      name;

  function new(krn_tests tests);
    this.tests = tests;
    env = tests.env;
    model = tests.model;
    traffic = tests.traffic;
    name = tests.name;
  endfunction

  task run();
    case (name)
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
endclass
