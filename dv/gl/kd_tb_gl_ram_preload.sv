// Power-up contents of the trail trace table macros in the netlist
module kd_tb_gl_ram_preload;

  // The macro model starts every word at X, and a table byte write reads its word and writes it
  // back under SECDED, so a word never written before would keep X for good. A real macro powers
  // up holding some value, so we fill the three table macros of both instances from the seed at
  // time zero, as dv/tb/kd_tb_ram_preload.sv does at RTL. The other macros keep their X start.
  initial begin
    for (int i = 0; i < 256; i++) begin
      tb_otne.u_a.\u_tti.u_ram.g_macro.u_tile.g_row[0].g_column[0].u_tile .mem[i] = $urandom;
      tb_otne.u_a.\u_tti.u_ram.g_macro.u_tile.g_row[1].g_column[0].u_tile .mem[i] = $urandom;
      tb_otne.u_a.\u_tti.u_ram.g_macro.u_tile.g_row[2].g_column[0].u_tile .mem[i] = $urandom;
      tb_otne.u_b.\u_tti.u_ram.g_macro.u_tile.g_row[0].g_column[0].u_tile .mem[i] = $urandom;
      tb_otne.u_b.\u_tti.u_ram.g_macro.u_tile.g_row[1].g_column[0].u_tile .mem[i] = $urandom;
      tb_otne.u_b.\u_tti.u_ram.g_macro.u_tile.g_row[2].g_column[0].u_tile .mem[i] = $urandom;
    end
  end

endmodule

bind tb_otne kd_tb_gl_ram_preload u_ram_preload ();
