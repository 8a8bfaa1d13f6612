// State store backdoor

module bzt_ada_backdoor;

  import bzt_ada_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ada_tb_pkg::*;

  // Reach the flop array of the RAM wrapper from inside the state unit. The
  // macro build keeps its words in the macro models, which this does not reach.
  class flops_access extends bzt_ada_store_access;
    virtual function bit reachable();
`ifdef BZT_RAM_MACROS
      return 1'b0;
`else
      return 1'b1;
`endif
    endfunction

    virtual function state_code_t peek(input int unsigned word);
`ifdef BZT_RAM_MACROS
      fail("backdoor: the state store is built from RAM macros");
      return '0;
`else
      return u_ram.g_flops.mem_q[word];
`endif
    endfunction

    virtual function void poke(input int unsigned word, input state_code_t code);
`ifdef BZT_RAM_MACROS
      fail("backdoor: the state store is built from RAM macros");
`else
      u_ram.g_flops.mem_q[word] = code;
`endif
    endfunction
  endclass

  initial begin
    flops_access access;
    access = new();
    ada_store = access;
  end

endmodule

bind bzt_ada_state bzt_ada_backdoor u_tb_backdoor ();
