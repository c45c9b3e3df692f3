// ---------------------------------------------------------------------------
// sk_tests_queue.svh : job queue and register tests
// ---------------------------------------------------------------------------
// Included inside class sk_tests.

  task queue_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
