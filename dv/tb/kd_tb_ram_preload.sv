// Power-up contents of the trail trace table RAMs, for runs that otherwise start from X
module kd_tb_ram_preload;

  // A real RAM powers up with some word in every address, and the table loads rely on that: a
  // byte write reads its word, merges the byte and writes the word back with fresh SECDED bits.
  // The behavioural array would read X there and keep it, so we fill both tables from the seed at
  // time zero and leave every register of the design at X.
`ifndef KD_RAM_MACROS
  initial begin
    for (int i = 0; i < $size(tb_otne.u_a.u_tti.u_ram.g_array.cells); i++) begin
      tb_otne.u_a.u_tti.u_ram.g_array.cells[i] = {$urandom, $urandom};
      tb_otne.u_b.u_tti.u_ram.g_array.cells[i] = {$urandom, $urandom};
    end
  end
`else
  initial $fatal(1, "the table preload reaches the behavioural RAM arrays only");
`endif

endmodule

bind tb_otne kd_tb_ram_preload u_ram_preload ();
