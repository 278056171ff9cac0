module spt_qrd_load
  import spt_pkg::*;
  import spt_qrd_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic           [ NumTenants-1:0]            flush_i,
    input  logic                                        grant_i,
    input  spt_tenant_t                                 grant_tenant_i,
    input  spt_matrix_id_t                              grant_id_i,
    output logic                                        qrd_desc_rd_req_o,
    output spt_tenant_t                                 qrd_desc_rd_tenant_o,
    output spt_tag_t                                    qrd_desc_rd_tag_o,
    input  logic                                        desc_qrd_rd_gnt_i,
    input  logic                                        desc_qrd_rd_valid_i,
    input  spt_job_t                                    desc_qrd_rd_job_i,
    output logic                                        qrd_ing_chan_rd_en_o,
    output spt_tenant_t                                 qrd_ing_chan_rd_tenant_o,
    output logic           [            5:0]            qrd_ing_chan_rd_addr_o,
    input  logic           [  ChanDataW-1:0]            ing_qrd_chan_rd_data_i,
    output logic                                        wr_en_o,
    output logic           [BufferAddrW-1:0]            wr_addr_o,
    output spt_qrd_chunk_t                              wr_data_o,
    output logic                                        busy_o,
    output spt_tenant_t                                 tenant_o,
    output logic                                        loaded_o,
    input  logic                                        release_i,
    output spt_matrix_id_t                              loaded_id_o,
    output spt_job_t                                    loaded_job_o,
    output logic           [  MaxLayers-1:0][NormW-1:0] loaded_norm_o,
    output logic           [    ColumnW-1:0]            loaded_pivot_o
);

  localparam int unsigned SquareW = 2 * SampleW;
  localparam int unsigned BeatSumW = SquareW + 4;
  localparam int unsigned ColSumW = BeatSumW + 3;
  localparam int unsigned SigmaSqW = 2 * SigmaW;

  typedef enum logic [2:0] {
    StIdle,
    StRequest,
    StJob,
    StRead,
    StDrain,
    StLoaded
  } state_e;

  state_e                           state_q;
  logic                             abort_q;
  spt_tenant_t                      tenant_q;
  spt_matrix_id_t                   id_q;
  spt_job_t                         job_q;
  logic           [LayerCountW-1:0] layers_q;
  logic           [    ColumnW-1:0] rd_col_q;
  logic           [            2:0] rd_beat_q;
  logic           [   SigmaSqW-1:0] sigma_sq_q;

  logic                             flush_now;
  logic                             read_last;

  assign flush_now = flush_i[tenant_q];
  assign read_last = rd_beat_q == 3'd7 && LayerCountW'(rd_col_q) == layers_q - LayerCountW'(1);

  // read beat pipeline: data, registered beat, squares, beat sum, column sum
  logic                            data_valid_q;
  logic [  ColumnW-1:0]            data_col_q;
  logic [          2:0]            data_beat_q;
  logic                            beat_valid_q;
  logic                            beat_last_q;
  logic [  ColumnW-1:0]            beat_col_q;
  logic                            beat_sum_valid_q;
  logic                            beat_sum_last_q;
  logic [  ColumnW-1:0]            beat_sum_col_q;
  logic                            sq_valid_q;
  logic                            sq_last_q;
  logic [  ColumnW-1:0]            sq_col_q;
  logic [  SquareW-1:0]            sq_q             [2*RowsPerChanBeat];
  logic                            sum_valid_q;
  logic [  ColumnW-1:0]            sum_col_q;
  logic [  ColSumW-1:0]            sum_q;
  logic                            norm_valid_q;
  logic [  ColumnW-1:0]            best_col_q;
  logic [    NormW-1:0]            best_norm_q;
  logic [MaxLayers-1:0][NormW-1:0] norm_q;
  logic                            pipe_busy;

  assign pipe_busy = data_valid_q || beat_valid_q || sq_valid_q || beat_sum_valid_q || sum_valid_q ||
      norm_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= StIdle;
      abort_q  <= 1'b0;
      tenant_q <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          abort_q <= 1'b0;
          if (grant_i) begin
            state_q  <= StRequest;
            tenant_q <= grant_tenant_i;
          end
        end
        StRequest: begin
          if (flush_now) begin
            state_q <= StIdle;
          end else if (desc_qrd_rd_gnt_i) begin
            state_q <= StJob;
          end
        end
        StJob: begin
          if (flush_now) begin
            abort_q <= 1'b1;
          end
          if (desc_qrd_rd_valid_i) begin
            state_q <= (abort_q || flush_now) ? StIdle : StRead;
          end
        end
        StRead: begin
          if (flush_now || read_last) begin
            state_q <= StDrain;
            abort_q <= flush_now;
          end
        end
        StDrain: begin
          if (flush_now) begin
            abort_q <= 1'b1;
          end
          if (!pipe_busy) begin
            state_q <= (abort_q || flush_now) ? StIdle : StLoaded;
          end
        end
        StLoaded: begin
          if (release_i || flush_now) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == StIdle && grant_i) begin
      id_q <= grant_id_i;
    end
    if (state_q == StJob && desc_qrd_rd_valid_i) begin
      job_q     <= desc_qrd_rd_job_i;
      layers_q  <= desc_qrd_rd_job_i.desc.layers;
      rd_col_q  <= '0;
      rd_beat_q <= '0;
    end else if (state_q == StRead) begin
      rd_beat_q <= rd_beat_q + 3'd1;
      if (rd_beat_q == 3'd7) begin
        rd_col_q <= rd_col_q + ColumnW'(1);
      end
    end
  end

  // the square is taken from the job register, because the job port arrives late in its cycle
  always_ff @(posedge clk) begin
    if (state_q == StRead) begin
      sigma_sq_q <= SigmaSqW'(job_q.sigma) * SigmaSqW'(job_q.sigma);
    end
  end

  assign qrd_desc_rd_req_o        = state_q == StRequest && !flush_now;
  assign qrd_desc_rd_tenant_o     = tenant_q;
  assign qrd_desc_rd_tag_o        = id_q.tag;
  assign qrd_ing_chan_rd_en_o     = state_q == StRead && !flush_now;
  assign qrd_ing_chan_rd_tenant_o = tenant_q;
  assign qrd_ing_chan_rd_addr_o   = {rd_col_q, rd_beat_q};

  // chunk assembly: two beats make a chunk; the sigma chunk goes out on beat 0
  spt_qrd_entry_t [RowsPerChanBeat-1:0] beat_entries;
  spt_qrd_entry_t [RowsPerChanBeat-1:0] half_q;
  spt_cplx16_t    [RowsPerChanBeat-1:0] beat_codes;

  assign beat_codes = ing_qrd_chan_rd_data_i;

  always_comb begin
    for (int row = 0; row < RowsPerChanBeat; row++) begin
      beat_entries[row].re = QrdEntryW'(signed'({beat_codes[row].re, 4'b0000}));
      beat_entries[row].im = QrdEntryW'(signed'({beat_codes[row].im, 4'b0000}));
    end
  end

  // the sigma chunk uses the write port on beat 0, a data chunk on every odd beat
  logic write_slot;

  assign write_slot = data_beat_q[0] || data_beat_q == 3'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q <= 1'b0;
      wr_en_o      <= 1'b0;
    end else begin
      data_valid_q <= qrd_ing_chan_rd_en_o;
      wr_en_o      <= data_valid_q && write_slot && !abort_q;
    end
  end

  always_ff @(posedge clk) begin
    if (qrd_ing_chan_rd_en_o) begin
      data_col_q  <= rd_col_q;
      data_beat_q <= rd_beat_q;
    end
    if (data_valid_q) begin
      if (!data_beat_q[0]) begin
        half_q <= beat_entries;
      end
      if (data_beat_q == 3'd0) begin
        wr_addr_o <= buffer_addr(data_col_q, ChunkW'(Chunks - 1));
        wr_data_o <= '0;
        wr_data_o[data_col_q].re <= QrdEntryW'(job_q.sigma);
      end else begin
        wr_addr_o <= buffer_addr(data_col_q, ChunkW'(data_beat_q[2:1]));
        wr_data_o <= {beat_entries, half_q};
      end
    end
  end

  // column norms, squared from a registered copy of the beat because the read data arrives late
  spt_cplx16_t [RowsPerChanBeat-1:0] beat_codes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      sq_valid_q   <= 1'b0;
      sum_valid_q  <= 1'b0;
      norm_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= data_valid_q;
      sq_valid_q   <= beat_valid_q;
      sum_valid_q  <= beat_sum_valid_q && beat_sum_last_q;
      norm_valid_q <= sum_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid_q) begin
      beat_col_q   <= data_col_q;
      beat_last_q  <= data_beat_q == 3'd7;
      beat_codes_q <= beat_codes;
    end
    if (beat_valid_q) begin
      sq_col_q  <= beat_col_q;
      sq_last_q <= beat_last_q;
      for (int row = 0; row < RowsPerChanBeat; row++) begin
        sq_q[2*row]   <= SquareW'(beat_codes_q[row].re * beat_codes_q[row].re);
        sq_q[2*row+1] <= SquareW'(beat_codes_q[row].im * beat_codes_q[row].im);
      end
    end
  end

  // beat sum of the 16 squares, then the column sum a cycle later
  logic [BeatSumW-1:0] beat_sum;
  logic [BeatSumW-1:0] beat_sum_q;
  logic [ ColSumW-1:0] col_acc_q;
  logic                col_first_q;

  always_comb begin
    beat_sum = '0;
    for (int term = 0; term < 2 * RowsPerChanBeat; term++) begin
      beat_sum += BeatSumW'(sq_q[term]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_sum_valid_q <= 1'b0;
    end else begin
      beat_sum_valid_q <= sq_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sq_valid_q) begin
      beat_sum_last_q <= sq_last_q;
      beat_sum_col_q  <= sq_col_q;
      beat_sum_q      <= beat_sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_first_q <= 1'b1;
    end else if (state_q == StJob) begin
      // a flushed load can stop inside a column, so every load starts a fresh column sum
      col_first_q <= 1'b1;
    end else if (beat_sum_valid_q) begin
      col_first_q <= beat_sum_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_sum_valid_q) begin
      col_acc_q <= col_first_q ? ColSumW'(beat_sum_q) : col_acc_q + ColSumW'(beat_sum_q);
      if (beat_sum_last_q) begin
        sum_col_q <= beat_sum_col_q;
        sum_q     <= col_first_q ? ColSumW'(beat_sum_q) : col_acc_q + ColSumW'(beat_sum_q);
      end
    end
  end

  logic [NormW-1:0] col_norm;

  assign col_norm = (NormW'(sum_q) << 8) + NormW'(sigma_sq_q);

  always_ff @(posedge clk) begin
    if (sum_valid_q) begin
      norm_q[sum_col_q] <= col_norm;
      if (sum_col_q == '0 || col_norm < best_norm_q) begin
        best_col_q  <= sum_col_q;
        best_norm_q <= col_norm;
      end
    end
  end

  assign busy_o         = state_q != StIdle;
  assign tenant_o       = tenant_q;
  assign loaded_o       = state_q == StLoaded;
  assign loaded_id_o    = id_q;
  assign loaded_job_o   = job_q;
  assign loaded_norm_o  = norm_q;
  assign loaded_pivot_o = best_col_q;

endmodule
