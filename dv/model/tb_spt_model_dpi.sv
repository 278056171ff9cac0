module tb_spt_model_dpi;
  import spt_pkg::*;

  import "DPI-C" function void spt_model_job(
    input int elems,
    input int group,
    input int layers,
    input int qam_word,
    input int nvar,
    input int list,
    input int sparse,
    input int budget,
    input int clip,
    input int threshold,
    input int budget_cap,
    output int fault,
    output int budget_eff,
    output int sigma,
    output int inv_mant,
    output int inv_shift,
    output longint clip_radius,
    output longint thr_radius
  );
  import "DPI-C" function void spt_model_qrd_group(
    input int layers,
    input int qam_word,
    input int nvar,
    input int tag,
    input int list,
    input int sparse,
    input int budget,
    input int clip,
    input int threshold,
    input bit [31:0] chan[512],
    output int perm[8],
    output bit [31:0] q[512],
    output int r[128],
    output bit [31:0] slot[88],
    output int slot_count
  );
  import "DPI-C" function void spt_model_rotate(
    input int layers,
    input bit [31:0] q[512],
    input bit [31:0] y[64],
    output int ybar[16]
  );
  import "DPI-C" function int spt_model_element(
    input bit [31:0] words[104],
    output int llr[64],
    output int bytes,
    output int exhausted,
    output int nodes
  );
  import "DPI-C" function int spt_model_set_apri(
    input bit [31:0] words[120],
    input int flagged,
    input int apri[64],
    output bit [31:0] out[120],
    output int word_count
  );
  import "DPI-C" function int spt_model_search(
    input bit [31:0] words[120],
    output int llr[64],
    output int posterior[64],
    output int bytes,
    output int exhausted,
    output int nodes
  );

  bit [31:0] chan[512];
  bit [31:0] q[512];
  bit [31:0] slot[88];
  bit [31:0] y[64];
  bit [31:0] words[104];
  bit [31:0] long_words[120];
  bit [31:0] flagged_words[120];
  int apri[64];
  int posterior[64];
  int perm[8];
  int r[128];
  int ybar[16];
  int llr[64];
  int slot_count, bytes, exhausted, nodes, status, errors, word_count;
  int fault, budget_eff, sigma, inv_mant, inv_shift;
  longint clip_radius, thr_radius;

  function automatic logic [SlotDataW-1:0] word_of(int w);
    logic [SlotDataW-1:0] value;
    for (int i = 0; i < 8; i++) value[32*i+:32] = slot[8*w+i];
    return value;
  endfunction

  initial begin
    spt_slot_hdr_t job;
    spt_load_hdr_t hdr;
    spt_layer_const_t lc;
    logic [SlotDataW-1:0] word;
    int n;
    int total;
    n = 4;
    errors = 0;
    for (int j = 0; j < n; j++)
    for (int i = 0; i < 64; i++)
    chan[64*j+i] = {
      16'($signed(((i * 37 + j * 101) % 4001) - 2000)),
      16'($signed(((i * 53 + j * 17) % 3001) - 1500))
    };
    for (int i = 0; i < 64; i++)
    y[i] = {16'($signed(((i * 29) % 2001) - 1000)), 16'($signed(((i * 71) % 2501) - 1250))};

    spt_model_job(100, 64, n, 'haa, 41943, 8, 14, 128, 64, 8, 'hfffff, fault, budget_eff, sigma,
                  inv_mant, inv_shift, clip_radius, thr_radius);
    if (fault != 0 || budget_eff != 128 || sigma != 3276 || inv_mant != 102400 || inv_shift != 16 ||
        clip_radius != 64 * 41943 || thr_radius != 8 * 41943)
      errors++;

    spt_model_qrd_group(n, 'haa, 41943, 7, 8, 14, 128, 64, 8, chan, perm, q, r, slot, slot_count);
    if (slot_count != 1 + 2 + 2) errors++;
    word = word_of(0);
    job  = word[$bits(spt_slot_hdr_t)-1:0];
    if (job.tag != 8'd7 || job.layers != 4'(n) || job.list != 5'd8 || job.sparse != 5'd14 ||
        job.budget != 20'd128 || job.clip != 7'd64 || job.clip_radius != 36'(clip_radius) ||
        job.inv_mant != 17'd102400 || job.inv_shift != 5'd16 || job.qam[3] != 2'd2)
      errors++;
    for (int k = 0; k < n; k++) if (job.perm[k] != 3'(perm[k]) || r[2*(8*k+k)] <= 0) errors++;
    if (word[SlotDataW-1:$bits(spt_slot_hdr_t)] != '0) errors++;
    lc = word_of(1) [$bits(spt_layer_const_t)-1:0];
    if (lc.rd == '0 || lc.e == '0 || lc.g == '0 || lc.csm == '0 || lc.csx > 5'd17) errors++;

    spt_model_rotate(n, q, y, ybar);

    // load record from the package structs
    hdr = '0;
    hdr.tenant = 2'd1;
    hdr.elem.tag = 8'd7;
    hdr.elem.index = 16'd3;
    hdr.rob = 8'd9;
    hdr.job = job;
    words = '{default: '0};
    for (int i = 0; i < 8; i++) words[i] = 32'(SlotDataW'(hdr) >> (32 * i));
    for (int w = 1; w < slot_count; w++) for (int i = 0; i < 8; i++) words[8*w+i] = slot[8*w+i];
    word = '0;
    for (int k = 0; k < n; k++) begin
      spt_cplx24_t v;
      v.re = 24'(ybar[2*k]);
      v.im = 24'(ybar[2*k+1]);
      word[48*k+:48] = v;
    end
    for (int i = 0; i < 8; i++) words[8*slot_count+i] = word[32*i+:32];
    total = slot_count + 1;
    if (total != int'(load_words(4'(n))) || int'(load_beats(4'(n))) != (total + 1) / 2) errors++;

    status = spt_model_element(words, llr, bytes, exhausted, nodes);
    if (status != 0 || bytes != 24 || nodes <= 0 || nodes > 128) errors++;
    for (int b = 0; b < bytes; b++) if (llr[b] > 64 || llr[b] < -64) errors++;

    // the element flagged, a-priori -128 on every bit but +127 on bit 5 (layer 0, label 5)
    long_words = '{default: '0};
    for (int i = 0; i < 104; i++) long_words[i] = words[i];
    for (int i = 0; i < 64; i++) apri[i] = i == 5 ? 127 : -128;
    status = spt_model_set_apri(long_words, 1, apri, flagged_words, word_count);
    if (status != 0 || word_count != int'(elem_load_words(4'(n), 1'b1)) ||
        (word_count + 1) / 2 != int'(elem_load_beats(4'(n), 1'b1)))
      errors++;
    word = '0;
    for (int i = 0; i < 8; i++) word[32*i+:32] = flagged_words[8*total+i];
    for (int l = 0; l < 4; l++)
    for (int j = 0; j < 8; j++)
    if (word[64*l+8*j+:8] != ((l == 0 && j == 5) ? 8'sd127 : j < 6 ? -8'sd128 : 8'sd0)) errors++;
    for (int i = 0; i < 8; i++) word[32*i+:32] = flagged_words[i];
    hdr = word[$bits(spt_load_hdr_t)-1:0];
    if (!hdr.job.apri || hdr.job.nvar != 28'd41943 || hdr.rob != 8'd9) errors++;
    status = spt_model_search(flagged_words, llr, posterior, bytes, exhausted, nodes);
    if (status != 0 || bytes != 24) errors++;
    for (int b = 0; b < bytes; b++) begin
      int a, limit, extrinsic;
      a = b == 5 ? 127 : -128;
      limit = a < 0 ? 64 - a : 64 + a;
      extrinsic = posterior[b] - a;
      if (posterior[b] > limit || posterior[b] < -limit) errors++;
      if (llr[b] != (extrinsic > 64 ? 64 : extrinsic < -64 ? -64 : extrinsic)) errors++;
    end
    $display(
        "spt_model_dpi: perm %0d %0d %0d %0d, bytes %0d, nodes %0d, exhausted %0d, llr0 %0d, errors %0d",
        perm[0], perm[1], perm[2], perm[3], bytes, nodes, exhausted, llr[0], errors);
    if (errors != 0) $fatal(1, "spt_model DPI-C check failed");
    $finish;
  end
endmodule
