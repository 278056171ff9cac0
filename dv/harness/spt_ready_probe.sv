module spt_ready_probe
  import spt_pkg::*;
(
    input logic           [NumTenants-1:0] ing_rot_elem_valid_o,
    input logic           [NumTenants-1:0] rot_ing_elem_pop_i,
    input logic           [NumTenants-1:0] ing_ant_discard_o,
    input logic           [NumTenants-1:0] ing_qrd_matrix_valid_o,
    input logic           [NumTenants-1:0] qrd_ing_matrix_pop_i,
    input logic           [NumTenants-1:0] sto_vec_pop_i,
    input logic           [NumTenants-1:0] ing_fe_record_done_o,
    input logic                            ing_sto_vec_valid_o,
    input spt_tenant_t                     ing_sto_vec_tenant_o,
    // verilator lint_off UNUSEDSIGNAL
    // only the kind of an entry is looked at
    input spt_vec_entry_t                  ing_sto_vec_entry_o,
    // verilator lint_on UNUSEDSIGNAL
    input logic           [NumTenants-1:0] sto_slot_avail_i,
    input logic           [NumTenants-1:0] ing_apri_release_o
);

  import "DPI-C" function void spt_ready_probe_attach();
  import "DPI-C" function void spt_ready_levels(
    input int ant_pop,
    input int ant_discard,
    input int chan_pop,
    input int vec_pop,
    input int record_done,
    input int release_entry,
    input int slot_avail,
    input int apri_release
  );

  logic [NumTenants-1:0] ant_pop;
  logic [NumTenants-1:0] chan_pop;
  logic [NumTenants-1:0] release_entry;

  assign ant_pop  = ing_rot_elem_valid_o & rot_ing_elem_pop_i;
  assign chan_pop = ing_qrd_matrix_valid_o & qrd_ing_matrix_pop_i;

  always_comb begin
    release_entry = '0;
    if (ing_sto_vec_valid_o && ing_sto_vec_entry_o.kind == VecKindRelease) begin
      release_entry[ing_sto_vec_tenant_o] = 1'b1;
    end
  end

  initial spt_ready_probe_attach();

  // the harness reads the levels between the evaluations of a cycle's two clock edges
  always_comb begin
    spt_ready_levels(32'(ant_pop), 32'(ing_ant_discard_o), 32'(chan_pop), 32'(sto_vec_pop_i),
                     32'(ing_fe_record_done_o), 32'(release_entry), 32'(sto_slot_avail_i),
                     32'(ing_apri_release_o));
  end

endmodule

bind spt_ingress spt_ready_probe u_spt_ready_probe (.*);
