// Pick one hart's bit of a per-hart vector
function sel_hart;
  input [NUM_HARTS-1:0] vec;
  input [HART_W-1:0] hart;
  integer n;
  begin
    sel_hart = 1'b0;
    for (n = 0; n < NUM_HARTS; n = n + 1) begin
      if (hart == n[HART_W-1:0]) sel_hart = vec[n];
    end
  end
endfunction
