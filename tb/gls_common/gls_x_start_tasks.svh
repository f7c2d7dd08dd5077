// Start-from-X checks of the companion gate-level benches, included in each bench's module: the
// bench lists its CONTROLS control outputs first among its OUTPUTS outputs in output_value()
// and output_name(), and counts its checks and fails through fail().
// Outputs without unknown bits among the first `count` (the control outputs come first)
function automatic int unsigned known_outputs(input int unsigned count);
  int unsigned known = 0;
  for (int unsigned i = 0; i < count; i++) known += !$isunknown(output_value(i));
  return known;
endfunction

// Before reset is first asserted every control output must have unknown bits: otherwise the
// start from X is not real and the reset checks below prove nothing
task automatic check_unknown_before_reset();
  int unsigned unknown_controls;
  int unsigned unknown;
  unknown_controls = CONTROLS - known_outputs(CONTROLS);
  unknown = OUTPUTS - known_outputs(OUTPUTS);
  $display("before reset: %0d of %0d control outputs unknown, %0d of %0d outputs",
           unknown_controls, CONTROLS, unknown, OUTPUTS);
  for (int unsigned i = 0; i < CONTROLS; i++) begin
    checks++;
    if (!$isunknown(output_value(i)))
      fail($sformatf(
           "%0s = %h known before reset: not started from X", output_name(i), output_value(i)));
  end
endtask
