// ============================================================================
// wjr_test_dispatch.svh : Test dispatch macro of the top-level testbenches
// ============================================================================

// Every test runs in a process of its own, started by one WJR_TEST line of
// its area's file, so it becomes a separate function of the model and the
// C++ compiler gets many moderate files instead of one huge coroutine. The
// process waits one time step, as the single dispatch process did, so that
// the test meets the clock generators in the same order and every run
// repeats its earlier cycle counts. The including module declares
// test_name and test_claimed.
`ifndef WJR_TEST_DISPATCH_SVH
`define WJR_TEST_DISPATCH_SVH

`define WJR_TEST(NAME, CALL) \
  initial begin \
    #1; \
    if (test_name == NAME) begin \
      test_claimed = 1'b1; \
      CALL; \
    end \
  end

`endif
