// cycle loop: outputs are looked at just after the falling edge, inputs change at it
initial begin
  idle_inputs();
  clear_model();
  forever begin
    @(negedge clk_i);
    cycle++;
    if (!rst_ni) begin
      idle_inputs();
      if (outputs_active()) begin
        fail("outputs active during reset");
      end
      if (reset_cycles > 0) begin
        reset_cycles--;
      end else begin
        rst_ni = 1'b1;
      end
    end
    if (rst_ni) begin
      drive();
      #1;
      observe();
      handshakes();
      if (reset_request) begin
        #2;
        rst_ni = 1'b0;
        reset_request = 1'b0;
        clear_model();
      end
    end
  end
end
