// cedar_reg_if: the APB-style register port of a companion block as a bench sees it
// (Companion blocks: shared conventions, register port). The bench's master drives req; the
// block answers on rsp.
interface cedar_reg_if (
    input logic clk_i
);

  cedar_pkg::reg_req_t req;
  cedar_pkg::reg_rsp_t rsp;

endinterface
