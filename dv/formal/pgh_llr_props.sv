// Codeword buffer conservation properties

module pgh_llr_props
  import pgh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic bind_valid_i,
    input partition_t bind_partition_i,
    input logic [NumPartitions-1:0] can_bind_o,
    input buffer_t bind_buffer_o,
    input logic release_valid_i,
    input buffer_t release_buffer_i,
    input logic load_valid_i,
    input logic load_ready_o,
    input load_command_t load_i,
    input logic [NumBuffers-1:0] free,
    input logic [NumBuffers-1:0] release_mask,
    input logic [NumEngines-1:0] loader_active,
    input logic [NumEngines-1:0] loader_release,
    input buffer_t [NumEngines-1:0] loader_buffer,
    input logic [BufferWidth:0] free_count_o,
    input logic tmr_mismatch_o
);

  logic bind_take;
  logic load;
  logic [NumBuffers-1:0] commanded_q;
  logic [NumBuffers-1:0] loaded_by_engine;
  logic [NumBuffers-1:0] released_by_engine;
  logic [NumBuffers-1:0][2:0] sources;
  logic [NumBuffers-1:0][2:0] loaders;

  assign bind_take = bind_valid_i && can_bind_o[bind_partition_i];
  assign load = load_valid_i && load_ready_o;

  // Mark buffers from their load command to their release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commanded_q <= '0;
    end else begin
      for (int b = 0; b < NumBuffers; b++) begin
        if (load && load_i.buffer == buffer_t'(b)) begin
          commanded_q[b] <= 1'b1;
        end else if (released_by_engine[b]) begin
          commanded_q[b] <= 1'b0;
        end
      end
    end
  end

  // Count the releases and the loaders of each buffer
  always_comb begin
    loaded_by_engine   = '0;
    released_by_engine = '0;
    for (int b = 0; b < NumBuffers; b++) begin
      sources[b] = 3'(release_valid_i && release_buffer_i == buffer_t'(b));
      loaders[b] = '0;
      for (int e = 0; e < NumEngines; e++) begin
        if (loader_buffer[e] == buffer_t'(b)) begin
          sources[b] = sources[b] + 3'(loader_release[e]);
          loaders[b] = loaders[b] + 3'(loader_active[e]);
          if (loader_release[e]) released_by_engine[b] = 1'b1;
          if (loader_active[e]) loaded_by_engine[b] = 1'b1;
        end
      end
    end
  end

  // Start in reset
  logic initialized = 1'b0;

  always @(posedge clk_i) initialized <= 1'b1;

  always_comb begin
    if (!initialized) begin
      InitialReset : assume (!rst_ni);
    end
  end

  // Release by verdict and load only held buffers that have no load command
  always_comb begin
    if (rst_ni) begin
      if (release_valid_i) begin
        VerdictHeld : assume (!free[release_buffer_i] && !commanded_q[release_buffer_i]);
      end
      if (load_valid_i) begin
        LoadHeld : assume (!free[load_i.buffer] && !commanded_q[load_i.buffer]);
        LoadNotReleased : assume (!(release_valid_i && release_buffer_i == load_i.buffer));
      end
    end
  end

  // Check that every buffer is released once, by its verdict or at its load end
  for (genvar b = 0; b < NumBuffers; b++) begin : gen_buffer
    always_comb begin
      if (rst_ni) begin
        ReleaseOnce : assert (sources[b] <= 3'd1);
        LoaderEach : assert (loaders[b] == 3'(commanded_q[b]));
        if (commanded_q[b]) begin
          CommandedHeld : assert (!free[b]);
        end
        if (released_by_engine[b]) begin
          EngineReleaseCommanded : assert (commanded_q[b]);
        end
        if (release_mask[b]) begin
          ReleaseHeld : assert (!free[b]);
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (bind_take) begin
        BindFree :
        assert (free[bind_buffer_o] && !commanded_q[bind_buffer_o] && !release_mask[bind_buffer_o]);
      end
      FreeCount : assert (free_count_o == (BufferWidth + 1)'($countones(free)));
      NoMismatch : assert (!tmr_mismatch_o);
    end
  end

  // Reach a verdict release beside a load
  always_comb begin
    if (rst_ni) begin
      CoverVerdictWhileLoading : cover (release_valid_i && loader_active != '0);
      CoverTwoLoads : cover ($countones(loader_active) >= 2);
    end
  end

endmodule

bind pgh_llr pgh_llr_props u_props (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .bind_valid_i       (bind_valid_i),
    .bind_partition_i   (bind_partition_i),
    .can_bind_o         (can_bind_o),
    .bind_buffer_o      (bind_buffer_o),
    .release_valid_i    (release_valid_i),
    .release_buffer_i   (release_buffer_i),
    .load_valid_i       (load_valid_i),
    .load_ready_o       (load_ready_o),
    .load_i             (load_i),
    .free               (free),
    .release_mask       (release_mask),
    .loader_active      (loader_active),
    .loader_release     (loader_release),
    .loader_buffer      (loader_buffer),
    .free_count_o       (free_count_o),
    .tmr_mismatch_o     (tmr_mismatch_o)
);
