// Random source and checks for the PC benches

// The including bench imports lk_pkg, declares rng, passed and failed, and provides stop_here.

// Step the 32-bit xorshift generator
function automatic int unsigned rand_next();
  rng ^= rng << 13;
  rng ^= rng >> 17;
  rng ^= rng << 5;
  return rng;
endfunction

// Draw a random line of AXI_DATA_W bits
function automatic logic [AXI_DATA_W-1:0] rand_line();
  logic [AXI_DATA_W-1:0] line;
  for (int k = 0; k < AXI_DATA_W / 32; k++) line[32*k+:32] = rand_next();
  return line;
endfunction

// Count and print one named check
task automatic check(string name, bit ok, string detail);
  if (ok) begin
    passed++;
    $display("PASS %s (%s)", name, detail);
  end else begin
    failed++;
    $display("FAIL %s (%s)", name, detail);
    stop_here();
  end
endtask
