// Last maintenance choice of a subchannel: the higher class of the PRAC and refresh requests
module tmc_maint_arb
  import tmc_pkg::*;
(
  input  tmc_maint_src_t i_prac_req,
  input  tmc_maint_src_t i_ref_req,
  output tmc_maint_req_t o_maint
);

  // Both inputs are registered at their source, so this compare is the only logic in front
  // of the issue stage. The classes of the two sources never tie.
  logic prac_wins;

  assign prac_wins = i_prac_req.req.valid && (!i_ref_req.req.valid ||
    i_prac_req.pri >= i_ref_req.pri);
  assign o_maint = prac_wins ? i_prac_req.req : i_ref_req.req;

endmodule
