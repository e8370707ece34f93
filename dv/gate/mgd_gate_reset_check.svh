// Release reset, then require every control output known for IDLE_CYCLES
repeat (RESET_CYCLES) @(posedge clk);
#100 rst_n = 1'b1;
repeat (IDLE_CYCLES) begin
  @(negedge clk);
  if ($isunknown(control_outputs())) begin
    $display("ERROR: control outputs unknown after reset: %b", control_outputs());
    errors++;
  end
end
if (errors != 0) begin
  $error("%0d cycles with unknown control outputs", errors);
  $finish;
end
$display("control outputs after reset: %b", control_outputs());
$display("TEST PASSED");
$finish;
