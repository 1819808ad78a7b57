// Top-level tests of order and PFC state replayed from the protocol models

typedef class krn_tests_load;

class krn_tests_order;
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
        krn_tests_load load = new(tests);
        load.run();
      end
    endcase
  endtask
endclass

`include "krn_tests_load.svh"
