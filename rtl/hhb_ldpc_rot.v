module hhb_ldpc_rot #(
    parameter integer INVERSE = 0,
    parameter integer WIDTH = 8,
    parameter integer GROUPS = 4,
    parameter integer GROUP_LANES = 32,
    parameter integer SHIFT_W = 7
) (
    input  wire                                clk,
    input  wire [GROUPS*GROUP_LANES*WIDTH-1:0] s_data,
    input  wire [          GROUPS*SHIFT_W-1:0] s_shift,
    input  wire [                GROUPS*2-1:0] s_mode,
    output wire [GROUPS*GROUP_LANES*WIDTH-1:0] m_data
);

  localparam integer LANES = GROUPS * GROUP_LANES;
  localparam integer STAGES = SHIFT_W;
  localparam integer FIRST_STAGES = 4;
  localparam integer MODE_W = 2;

  wire [LANES*WIDTH-1:0] stage_in[0:STAGES];
  reg [LANES*WIDTH-1:0] first_reg;
  reg [LANES*WIDTH-1:0] second_reg;
  reg [GROUPS*SHIFT_W-1:0] shift_reg;
  reg [GROUPS*MODE_W-1:0] mode_reg;

  assign stage_in[0] = s_data;

  genvar stage;
  genvar lane;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      wire [LANES*WIDTH-1:0] source = (stage == FIRST_STAGES) ? first_reg : stage_in[stage];
      wire [GROUPS*SHIFT_W-1:0] shift = (stage < FIRST_STAGES) ? s_shift : shift_reg;
      wire [GROUPS*MODE_W-1:0] mode = (stage < FIRST_STAGES) ? s_mode : mode_reg;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam integer GROUP = lane / GROUP_LANES;
        localparam integer STEP = (1 << stage);
        // source lane for segments of 32, 64 and 128 lanes
        localparam integer SIZE0 = GROUP_LANES;
        localparam integer SIZE1 = 2 * GROUP_LANES;
        localparam integer SIZE2 = 4 * GROUP_LANES;
        localparam integer BASE0 = (lane / SIZE0) * SIZE0;
        localparam integer BASE1 = (lane / SIZE1) * SIZE1;
        localparam integer BASE2 = (lane / SIZE2) * SIZE2;
        localparam integer MOVE0 = (INVERSE != 0) ? (SIZE0 - (STEP % SIZE0)) : STEP;
        localparam integer MOVE1 = (INVERSE != 0) ? (SIZE1 - (STEP % SIZE1)) : STEP;
        localparam integer MOVE2 = (INVERSE != 0) ? (SIZE2 - (STEP % SIZE2)) : STEP;
        localparam integer FROM0 = BASE0 + ((lane - BASE0 + MOVE0) % SIZE0);
        localparam integer FROM1 = BASE1 + ((lane - BASE1 + MOVE1) % SIZE1);
        localparam integer FROM2 = BASE2 + ((lane - BASE2 + MOVE2) % SIZE2);

        wire [MODE_W-1:0] lane_mode = mode[GROUP*MODE_W+:MODE_W];
        wire lane_bit = shift[GROUP*SHIFT_W+stage];
        reg [WIDTH-1:0] moved;

        always @(*) begin
          case (lane_mode)
            2'd0: moved = source[FROM0*WIDTH+:WIDTH];
            2'd1: moved = source[FROM1*WIDTH+:WIDTH];
            default: moved = source[FROM2*WIDTH+:WIDTH];
          endcase
        end

        assign stage_in[stage+1][lane*WIDTH+:WIDTH] = lane_bit ? moved : source[lane*WIDTH+:WIDTH];
      end
    end
  endgenerate

  // pipeline registers after the short and the long shifts
  always @(posedge clk) begin
    first_reg  <= stage_in[FIRST_STAGES];
    second_reg <= stage_in[STAGES];
    shift_reg  <= s_shift;
    mode_reg   <= s_mode;
  end

  assign m_data = second_reg;

endmodule
