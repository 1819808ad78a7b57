// Top-level tests of ECN marking, WRED and the CNP class

typedef class krn_tests_sched;

class krn_tests_ecn;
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
      default: begin
        krn_tests_sched next = new(tests);
        next.run();
      end
    endcase
  endtask
endclass

`include "krn_tests_sched.svh"
