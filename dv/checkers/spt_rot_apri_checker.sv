module spt_rot_apri_checker
  import spt_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [NumTenants-1:0] flush,

    input logic                           ant_rd_en,
    input spt_tenant_t                    ant_rd_tenant,
    input logic          [           1:0] ant_rd_beat,
    input spt_ing_elem_t [NumTenants-1:0] elem,
    input logic                           apri_capture,
    input logic          [     ApriW-1:0] apri_rd_data,
    input logic                           apri_pop,

    input logic                       vec_valid,
    input spt_tenant_t                vec_tenant,
    input spt_vec_entry_t             vec_entry,
    input logic           [ApriW-1:0] vec_apri
);

  localparam int unsigned ApriDepth = 4;
  localparam int unsigned ShadowDepth = 8;
  localparam int unsigned ShadowPtrW = 3;

  typedef struct packed {
    spt_tenant_t      tenant;
    spt_elem_id_t     elem;
    logic             read;
    logic [ApriW-1:0] data;
  } shadow_t;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the read that each capture answers
  logic              rd_en_q;
  spt_tenant_t       rd_tenant_q;
  logic        [1:0] rd_beat_q;
  logic              rd_flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_q     <= 1'b0;
      rd_tenant_q <= '0;
      rd_beat_q   <= '0;
      rd_flush_q  <= 1'b0;
    end else begin
      rd_en_q     <= ant_rd_en;
      rd_tenant_q <= ant_rd_tenant;
      rd_beat_q   <= ant_rd_beat;
      rd_flush_q  <= flush[ant_rd_tenant];
    end
  end

  // shadow of the block queue, in load order
  shadow_t [ShadowDepth-1:0] shadow_q;
  logic    [ ShadowPtrW-1:0] shadow_wptr_q;
  logic    [ ShadowPtrW-1:0] shadow_rptr_q;
  logic    [   ShadowPtrW:0] shadow_count_q;
  shadow_t                   shadow_head;

  assign shadow_head = shadow_q[shadow_rptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_wptr_q  <= '0;
      shadow_rptr_q  <= '0;
      shadow_count_q <= '0;
    end else begin
      if (apri_capture) begin
        shadow_q[shadow_wptr_q] <= '{
            tenant: rd_tenant_q,
            elem: elem[rd_tenant_q].elem,
            read: rd_en_q,
            data: apri_rd_data
        };
        shadow_wptr_q <= shadow_wptr_q + 1'b1;
      end
      if (apri_pop) begin
        shadow_rptr_q <= shadow_rptr_q + 1'b1;
      end
      shadow_count_q <= shadow_count_q + (ShadowPtrW + 1)'(apri_capture) -
          (ShadowPtrW + 1)'(apri_pop);
    end
  end

  // capture and queue room
  a_apri_capture_beat0 :
  assert property (apri_capture |-> rd_beat_q == 2'd0 && (rd_en_q || rd_flush_q));
  a_apri_unflagged_zero :
  assert property (apri_capture && rd_en_q && !elem[rd_tenant_q].apri |-> apri_rd_data == '0);
  a_apri_room :
  assert property (apri_capture |-> shadow_count_q < (ShadowPtrW + 1)'(ApriDepth) || apri_pop);
  a_apri_pop_nonempty :
  assert property (apri_pop |-> shadow_count_q != '0);

  // each vector entry carries the block read with its own element
  a_apri_with_vector :
  assert property (vec_valid && vec_entry.kind == VecKindVector |-> apri_pop);
  a_apri_pairing :
  assert property (vec_valid && vec_entry.kind == VecKindVector |->
                   shadow_head.tenant == vec_tenant && shadow_head.elem == vec_entry.elem)
  else
    $error(
        "a-priori block of t%0d tag %0d index %0d leaves with t%0d tag %0d index %0d",
        shadow_head.tenant,
        shadow_head.elem.tag,
        shadow_head.elem.index,
        vec_tenant,
        vec_entry.elem.tag,
        vec_entry.elem.index
    );
  a_apri_data :
  assert property (vec_valid && vec_entry.kind == VecKindVector && shadow_head.read |->
                   vec_apri == shadow_head.data);
  a_apri_release_zero :
  assert property (vec_valid && vec_entry.kind == VecKindRelease |-> vec_apri == '0);

  c_apri_full :
  cover property (apri_capture && shadow_count_q == (ShadowPtrW + 1)'(ApriDepth - 1));
  c_apri_flagged :
  cover property (vec_valid && vec_entry.kind == VecKindVector && vec_apri != '0);

endmodule

bind spt_rot spt_rot_apri_checker u_spt_rot_apri_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (cfg_i.tenant_flush),
    .ant_rd_en    (rot_ing_ant_rd_en_o),
    .ant_rd_tenant(rot_ing_ant_rd_tenant_o),
    .ant_rd_beat  (rot_ing_ant_rd_beat_o),
    .elem         (ing_rot_elem_i),
    .apri_capture (apri_capture),
    .apri_rd_data (ing_rot_apri_rd_data_i),
    .apri_pop     (apri_pop_q),
    .vec_valid    (rot_sto_vec_valid_o),
    .vec_tenant   (rot_sto_vec_tenant_o),
    .vec_entry    (rot_sto_vec_entry_o),
    .vec_apri     (rot_sto_vec_apri_o)
);
