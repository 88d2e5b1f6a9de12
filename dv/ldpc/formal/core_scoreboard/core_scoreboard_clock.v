// solver top: one clock edge every step, every other input free
module core_scoreboard_clock;

  reg clock = 1'b0;

  always @($global_clock) begin
    clock <= !clock;
  end

  core_scoreboard_formal u_harness (.i_clk(clock));

endmodule
