// Top-level tests of PFC mode changes, fairness and throughput

class krn_tests_review;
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
