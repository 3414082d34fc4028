module hhb_rsmp_cic (
    input  wire         clk,
    input  wire         rst,
    input  wire [  4:0] ratio,
    input  wire         start,
    input  wire         load,
    input  wire [229:0] load_state,
    input  wire         step,
    input  wire [ 23:0] s_data,
    output wire [229:0] state,
    output wire         m_valid,
    output wire [ 55:0] m_data
);

  localparam integer ACC_W = 28;
  localparam integer RAW_W = 12;
  localparam integer STAGES = 4;
  localparam integer PHASE_W = 4;
  localparam integer WARM_W = 2;
  localparam [WARM_W-1:0] WARM_DONE = 2'd3;

  // integrators, stage k adds the previous value of stage k - 1, so the last
  // stage lags the input by three samples and the decimation phase is offset
  // by the same amount
  reg [ACC_W-1:0] acc_reg[0:STAGES-1][0:1];
  reg [PHASE_W-1:0] phase_reg;
  reg [WARM_W-1:0] warm_reg;
  reg sample_valid_reg;
  reg [2*ACC_W-1:0] sample_reg;

  wire [PHASE_W-1:0] last_phase = ratio[PHASE_W-1:0] - 1'b1;
  wire [PHASE_W-1:0] first_phase = (ratio == 5'd2) ? 4'd1 :
                                   (ratio == 5'd3) ? 4'd0 : ratio[PHASE_W-1:0] - 4'd3;
  wire [PHASE_W-1:0] phase_now = start ? first_phase : phase_reg;
  wire [PHASE_W-1:0] phase_step = (phase_now == last_phase) ? {PHASE_W{1'b0}} : phase_now + 1'b1;
  wire take = step && !start && (warm_reg == WARM_DONE) && (phase_reg == last_phase);

  wire [ACC_W-1:0] input_ext[0:1];
  assign input_ext[0] = {{(ACC_W - RAW_W) {s_data[RAW_W-1]}}, s_data[RAW_W-1:0]};
  assign input_ext[1] = {{(ACC_W - RAW_W) {s_data[2*RAW_W-1]}}, s_data[2*RAW_W-1:RAW_W]};

  integer stage;
  integer part;

  // The integrators have no reset, because every step or output of a copy
  // follows its start or load, which writes all of them.
  always @(posedge clk) begin
    if (load) begin
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        for (part = 0; part < 2; part = part + 1) begin
          acc_reg[stage][part] <= load_state[(2*stage+part)*ACC_W+:ACC_W];
        end
      end
    end else if (start) begin
      for (part = 0; part < 2; part = part + 1) begin
        acc_reg[0][part] <= input_ext[part];
        for (stage = 1; stage < STAGES; stage = stage + 1) begin
          acc_reg[stage][part] <= {ACC_W{1'b0}};
        end
      end
    end else if (step) begin
      for (part = 0; part < 2; part = part + 1) begin
        acc_reg[0][part] <= acc_reg[0][part] + input_ext[part];
        for (stage = 1; stage < STAGES; stage = stage + 1) begin
          acc_reg[stage][part] <= acc_reg[stage][part] + acc_reg[stage-1][part];
        end
      end
    end
  end

  // decimation phase and warm-up
  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= {PHASE_W{1'b0}};
      warm_reg  <= {WARM_W{1'b0}};
    end else if (load) begin
      phase_reg <= load_state[8*ACC_W+:PHASE_W];
      warm_reg  <= load_state[8*ACC_W+PHASE_W+:WARM_W];
    end else if (start) begin
      phase_reg <= phase_step;
      warm_reg  <= 2'd1;
    end else if (step) begin
      phase_reg <= phase_step;
      if (warm_reg != WARM_DONE) begin
        warm_reg <= warm_reg + 1'b1;
      end
    end
  end

  // decimated sample, the newest value of the last integrator
  always @(posedge clk) begin
    if (rst) begin
      sample_valid_reg <= 1'b0;
    end else begin
      sample_valid_reg <= take;
    end
    if (take) begin
      for (part = 0; part < 2; part = part + 1) begin
        sample_reg[part*ACC_W+:ACC_W] <= acc_reg[STAGES-1][part] + acc_reg[STAGES-2][part];
      end
    end
  end

  genvar index;
  generate
    for (index = 0; index < 2 * STAGES; index = index + 1) begin : g_state
      assign state[index*ACC_W+:ACC_W] = acc_reg[index/2][index%2];
    end
  endgenerate

  assign state[8*ACC_W+:PHASE_W] = phase_reg;
  assign state[8*ACC_W+PHASE_W+:WARM_W] = warm_reg;
  assign m_valid = sample_valid_reg;
  assign m_data = sample_reg;

endmodule
