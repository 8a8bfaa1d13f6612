// APB4 slave port

module bzt_apb_port
  import bzt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [ApbStrbW-1:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,

    // Register side
    output logic                check_o,
    output logic                write_o,
    output logic [ApbAddrW-1:0] addr_o,
    output logic [ApbDataW-1:0] wdata_o,
    output logic                partial_strobe_o,
    output logic                accept_o,
    input  logic [ApbDataW-1:0] rdata_i,
    input  logic                refuse_i
);

  `include "bzt_assert.svh"

  // Take the transfer into registers in the setup cycle, check it in the
  // first access cycle and answer in the second. The manager holds the bus
  // until pready_o, so the copies equal the bus. A transfer starts on psel_i
  // alone, so that one whose setup fell in reset still completes.
  logic                check_q;
  logic                check_d;
  logic                ready_q;
  logic                ready_d;
  logic                sample;
  logic                write_q;
  logic                write_d;
  logic [ApbAddrW-1:0] addr_q;
  logic [ApbAddrW-1:0] addr_d;
  logic [ApbDataW-1:0] wdata_q;
  logic [ApbDataW-1:0] wdata_d;
  logic [ApbStrbW-1:0] strb_q;
  logic [ApbStrbW-1:0] strb_d;
  logic [ApbDataW-1:0] rdata_q;
  logic [ApbDataW-1:0] rdata_d;
  logic                slverr_q;
  logic                slverr_d;

  assign sample  = psel_i && !check_q && !ready_q;
  assign check_d = sample;
  assign ready_d = check_q;
  assign write_d = sample ? pwrite_i : write_q;
  assign addr_d  = sample ? {paddr_i[ApbAddrW-1:2], 2'b00} : addr_q;
  assign wdata_d = sample ? pwdata_i : wdata_q;
  assign strb_d  = sample ? pstrb_i : strb_q;

  // Protection is not checked
  logic unused_prot;
  assign unused_prot = ^pprot_i;

  // Decide the answer in the check cycle: read data, or a write refused for
  // a partial strobe or by the register side
  assign partial_strobe_o = strb_q != '1;
  assign rdata_d = (check_q && !write_q) ? rdata_i : '0;
  assign slverr_d = check_q && write_q && (partial_strobe_o || refuse_i);
  assign accept_o = check_q && write_q && !slverr_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q  <= 1'b0;
      ready_q  <= 1'b0;
      write_q  <= 1'b0;
      addr_q   <= '0;
      wdata_q  <= '0;
      strb_q   <= '0;
      rdata_q  <= '0;
      slverr_q <= 1'b0;
    end else begin
      check_q  <= check_d;
      ready_q  <= ready_d;
      write_q  <= write_d;
      addr_q   <= addr_d;
      wdata_q  <= wdata_d;
      strb_q   <= strb_d;
      rdata_q  <= rdata_d;
      slverr_q <= slverr_d;
    end
  end

  assign check_o = check_q;
  assign write_o = write_q;
  assign addr_o = addr_q;
  assign wdata_o = wdata_q;
  assign pready_o = ready_q;
  assign prdata_o = rdata_q;
  assign pslverr_o = slverr_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // Check the manager's side of the handshake
  `BZT_ASSERT(ApbStartWithSetup, $rose(psel_i) |-> !penable_i)
  `BZT_ASSERT(ApbSetupThenAccess, psel_i && !penable_i |=> psel_i && penable_i)
  `BZT_ASSERT(ApbHeldUntilReady, psel_i && penable_i && !pready_o |=> psel_i && penable_i)
  `BZT_ASSERT(ApbStableInTransfer, psel_i && !(penable_i && pready_o) |=> $stable(paddr_i)
                                   && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i)
                                   && $stable(pprot_i))

  // Check the slave's side
  `BZT_ASSERT(ApbOneWaitState, psel_i && !penable_i |=> !pready_o ##1 pready_o)
  `BZT_ASSERT(ApbReadyInAccess, pready_o |-> psel_i && penable_i)
  `BZT_ASSERT(ApbReadyOneCycle, pready_o |=> !pready_o)
  `BZT_ASSERT(ApbErrorWithReady, pslverr_o |-> pready_o)
  `BZT_ASSERT(ApbReadDataIdle, !pready_o |-> prdata_o == '0)
  `BZT_ASSERT(ApbNoReadError, pready_o && !pwrite_i |-> !pslverr_o)
  `BZT_ASSERT(ApbStrobeError, pready_o && pwrite_i && (pstrb_i != '1) |-> pslverr_o)

  // Keep ready and error low in reset. The first edge of a reset is skipped,
  // because a reset held from time zero has no falling edge and the flops
  // clear only at that clock edge.
  `BZT_ASSERT(ApbQuietInReset, !rst_ni ##1 !rst_ni |-> !pready_o && !pslverr_o, clk_i, 1'b1)

  // Keep the registered transfer equal to the bus while it runs
  `BZT_ASSERT(ApbAddressHeld, check_q || ready_q |-> addr_q[ApbAddrW-1:2] == paddr_i[ApbAddrW-1:2])
  `BZT_ASSERT(ApbWriteHeld, check_q || ready_q |-> write_q == pwrite_i)
  `BZT_ASSERT(ApbDataHeld, check_q || ready_q |-> (wdata_q == pwdata_i) && (strb_q == pstrb_i))

  `BZT_ASSERT_KNOWN(KnownReady, pready_o)
  `BZT_ASSERT_KNOWN(KnownError, pslverr_o)

  `BZT_COVER(BackToBack, pready_o ##1 psel_i && !penable_i)
  `BZT_COVER(WriteRefused, pslverr_o && !partial_strobe_o)
  `BZT_COVER(PartialStrobe, pslverr_o && (pstrb_i != '1))

endmodule
