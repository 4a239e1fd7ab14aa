// =============================================================================
// rp_ram_lost.svh : read word of a behavioural RAM after its cycle
// =============================================================================
// Included inside a RAM model that has a WIDTH parameter. Two-state simulation
// gets a random word instead of X.

`ifdef VERILATOR
  function automatic logic [WIDTH-1:0] lost_word();
    logic [WIDTH-1:0] word = '0;
    for (int unsigned part = 0; part < (WIDTH + 31) / 32; part++) begin
      word = (word << 32) ^ WIDTH'($urandom);
    end
    return word;
  endfunction
`else
  function automatic logic [WIDTH-1:0] lost_word();
    return 'x;
  endfunction
`endif
