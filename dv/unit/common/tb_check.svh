// check counters and random helpers of the unit testbenches, included inside the testbench module,
// which declares PRINT_LIMIT

int unsigned passed;
int unsigned failed;
int unsigned seed;
int          cycle;

function automatic void check(bit ok, string what);
  if (ok) begin
    passed++;
  end else begin
    failed++;
    if (failed <= PRINT_LIMIT) $display("seed %0d cycle %0d: FAIL %s", seed, cycle, what);
  end
endfunction

function automatic int rand_range(int low, int high);
  return low + int'($urandom % (high - low + 1));
endfunction

function automatic bit chance(int percent);
  return int'($urandom % 100) < percent;
endfunction
