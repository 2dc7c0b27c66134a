// Seeded random numbers and the pass/fail tally of the unit testbenches.
package tb_util_pkg;

  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void seed(input longint unsigned value);
    rng_state = value ^ 64'h9E37_79B9_7F4A_7C15;
    if (rng_state == 0) rng_state = 1;
  endfunction

  // xorshift64*
  function automatic longint unsigned rand64();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // xorshift32 on a state the caller keeps
  function automatic int unsigned xorshift32(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned range(input int unsigned low, input int unsigned high);
    return low + int'(rand64() % longint'(high - low + 1));
  endfunction

  // true with the given chance in percent
  function automatic bit chance(input int unsigned percent);
    return range(0, 99) < percent;
  endfunction

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL at %0t: %s", $time, what);
    end
  endfunction

  // Prints the tally as the last line and ends the run, nonzero on a failure.
  // The run ends through $finish or $fatal, so that a coverage build still
  // writes its data file.
  function automatic void finish();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0 && passed > 0) $finish;
    else $fatal(1, "unit test failed");
  endfunction

endpackage
