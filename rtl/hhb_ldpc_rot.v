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
  localparam integer LANE_STAGES = 5;
  localparam integer FIRST_STAGES = 4;
  localparam integer GROUP_SEL_W = SHIFT_W - LANE_STAGES;
  localparam integer MODE_W = 2;

  wire [LANES*WIDTH-1:0] stage_in[0:LANE_STAGES];
  wire [LANES*WIDTH-1:0] merged;
  reg [LANES*WIDTH-1:0] first_reg;
  reg [LANES*WIDTH-1:0] second_reg;
  reg [GROUPS*SHIFT_W-1:0] shift_reg;
  reg [GROUPS*MODE_W-1:0] mode_reg;

  assign stage_in[0] = s_data;

  // rotation within every group by the low shift bits
  genvar stage;
  genvar lane;
  generate
    for (stage = 0; stage < LANE_STAGES; stage = stage + 1) begin : g_stage
      wire [LANES*WIDTH-1:0] source = (stage == FIRST_STAGES) ? first_reg : stage_in[stage];
      wire [GROUPS*SHIFT_W-1:0] shift = (stage < FIRST_STAGES) ? s_shift : shift_reg;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam integer GROUP = lane / GROUP_LANES;
        localparam integer INDEX = lane % GROUP_LANES;
        localparam integer STEP = 1 << stage;
        localparam integer FROM_INDEX = (INVERSE != 0) ?
            ((INDEX + GROUP_LANES - STEP) % GROUP_LANES) : ((INDEX + STEP) % GROUP_LANES);
        localparam integer FROM = GROUP * GROUP_LANES + FROM_INDEX;

        assign stage_in[stage+1][lane*WIDTH+:WIDTH] = shift[GROUP*SHIFT_W+stage] ?
            source[FROM*WIDTH+:WIDTH] : source[lane*WIDTH+:WIDTH];
      end
    end

    // group select within the segment of 32, 64 or 128 lanes
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_merge
      localparam integer GROUP = lane / GROUP_LANES;
      localparam integer INDEX = lane % GROUP_LANES;
      localparam integer LIMIT = (INVERSE != 0) ? INDEX : (GROUP_LANES - 1 - INDEX);
      localparam [GROUP_SEL_W-1:0] OWN = GROUP[GROUP_SEL_W-1:0];
      localparam [LANE_STAGES-1:0] WRAP_ABOVE = LIMIT[LANE_STAGES-1:0];

      wire [GROUP_SEL_W-1:0] high = shift_reg[GROUP*SHIFT_W+LANE_STAGES+:GROUP_SEL_W];
      wire [MODE_W-1:0] mode = mode_reg[GROUP*MODE_W+:MODE_W];
      wire wrap;
      wire [GROUP_SEL_W-1:0] move = high + {{(GROUP_SEL_W - 1) {1'b0}}, wrap};
      wire [GROUP_SEL_W-1:0] offset = (INVERSE != 0) ? (~move + 1'b1) : move;
      reg [GROUP_SEL_W-1:0] from_group;

      // a lane whose rotation within its group wrapped around takes one group further
      if (LIMIT == GROUP_LANES - 1) begin : g_no_wrap
        assign wrap = 1'b0;
      end else begin : g_wrap
        assign wrap = (shift_reg[GROUP*SHIFT_W+:LANE_STAGES] > WRAP_ABOVE);
      end

      always @(*) begin
        case (mode)
          2'd0: from_group = OWN;
          2'd1: from_group = {OWN[GROUP_SEL_W-1], OWN[0] ^ offset[0]};
          default: from_group = OWN + offset;
        endcase
      end

      assign merged[lane*WIDTH+:WIDTH] =
          stage_in[LANE_STAGES][(from_group*GROUP_LANES+INDEX)*WIDTH+:WIDTH];
    end
  endgenerate

  // pipeline registers after shifts 1 to 8 and after the group select
  always @(posedge clk) begin
    first_reg  <= stage_in[FIRST_STAGES];
    second_reg <= merged;
    shift_reg  <= s_shift;
    mode_reg   <= s_mode;
  end

  assign m_data = second_reg;

endmodule
