// kd_lrx positions, lock states and position arithmetic, included once per
// module body and so without an include guard

// a line position is {frame number, lane word index}
localparam LRX_FRAME_W = 8;
localparam LRX_WORD_W = 9;
localparam LRX_POS_W = LRX_FRAME_W + LRX_WORD_W;

// lane lock states
localparam [1:0] LRX_HUNT = 2'd0;
localparam [1:0] LRX_FIRM = 2'd1;
localparam [1:0] LRX_PROV = 2'd2;

localparam LRX_OFFSET_W = 4;
localparam LRX_MISS_LIMIT = 3;
localparam LRX_FAS_TOLERANCE = 4;
localparam LRX_LANE_STEP = 20;

// FAS as it arrives on a lane (F6 F6, F6 28, 28 LLM)
localparam [39:0] LRX_FAS_FIXED = 40'hF6F6F62828;
localparam LRX_FAS_LAST_WORD = 2;

// The read pointer sits two lane words behind the most delayed lane, one
// for the write in the same cycle and one for that lane slipping back.
localparam LRX_READ_MARGIN = 2;

// lane words a provisional lane still feeds, enough for the arbiter to
// relock a slipped lane
localparam LRX_PROV_GRACE = 64;
localparam LRX_GRACE_W = 7;

// a candidate older than this many frames is dropped
localparam LRX_CAND_MAX_AGE = 19;

// signed circular distance between two positions
localparam LRX_DIST_W = 11;

function automatic [LRX_POS_W-1:0] lrx_pos_inc;
  input [LRX_POS_W-1:0] pos;
  reg [LRX_FRAME_W-1:0] frame;
  reg [ LRX_WORD_W-1:0] word;
  begin
    frame = pos[LRX_POS_W-1:LRX_WORD_W];
    word  = pos[LRX_WORD_W-1:0];
    if (word == KD_LANE_FRAME_WORDS - 1) begin
      word  = {LRX_WORD_W{1'b0}};
      frame = (frame == KD_LLM_MOD - 1) ? {LRX_FRAME_W{1'b0}} : frame + 1'b1;
    end else begin
      word = word + 1'b1;
    end
    lrx_pos_inc = {frame, word};
  end
endfunction

function automatic [LRX_POS_W-1:0] lrx_pos_add;
  input [LRX_POS_W-1:0] pos_a;
  input [LRX_POS_W-1:0] pos_b;
  reg [ LRX_WORD_W:0] word;
  reg [LRX_FRAME_W:0] frame;
  begin
    word  = {1'b0, pos_a[LRX_WORD_W-1:0]} + {1'b0, pos_b[LRX_WORD_W-1:0]};
    frame = {1'b0, pos_a[LRX_POS_W-1:LRX_WORD_W]} + {1'b0, pos_b[LRX_POS_W-1:LRX_WORD_W]};
    if (word >= KD_LANE_FRAME_WORDS) begin
      word  = word - KD_LANE_FRAME_WORDS;
      frame = frame + 1'b1;
    end
    if (frame >= KD_LLM_MOD) begin
      frame = frame - KD_LLM_MOD;
    end
    lrx_pos_add = {frame[LRX_FRAME_W-1:0], word[LRX_WORD_W-1:0]};
  end
endfunction

function automatic [LRX_POS_W-1:0] lrx_pos_sub;
  input [LRX_POS_W-1:0] pos_a;
  input [LRX_POS_W-1:0] pos_b;
  reg [ LRX_WORD_W:0] word;
  reg [LRX_FRAME_W:0] frame;
  begin
    word  = {1'b0, pos_a[LRX_WORD_W-1:0]} - {1'b0, pos_b[LRX_WORD_W-1:0]};
    frame = {1'b0, pos_a[LRX_POS_W-1:LRX_WORD_W]} - {1'b0, pos_b[LRX_POS_W-1:LRX_WORD_W]};
    if (word[LRX_WORD_W]) begin
      word  = word + KD_LANE_FRAME_WORDS;
      frame = frame - 1'b1;
    end
    if (frame[LRX_FRAME_W]) begin
      frame = frame + KD_LLM_MOD;
    end
    lrx_pos_sub = {frame[LRX_FRAME_W-1:0], word[LRX_WORD_W-1:0]};
  end
endfunction

// Positions more than a frame apart come back as far, because no window
// we check is wider than a frame. The frame difference is taken on nine
// bits, where 273 is -239 and 511 is -1.
function automatic [LRX_DIST_W:0] lrx_pos_dist;
  input [LRX_POS_W-1:0] pos_a;
  input [LRX_POS_W-1:0] pos_b;
  reg [ LRX_FRAME_W:0] frame_diff;
  reg [LRX_DIST_W-1:0] word_diff;
  begin
    frame_diff = {1'b0, pos_a[LRX_POS_W-1:LRX_WORD_W]} - {1'b0, pos_b[LRX_POS_W-1:LRX_WORD_W]};
    word_diff  = {2'b00, pos_a[LRX_WORD_W-1:0]} - {2'b00, pos_b[LRX_WORD_W-1:0]};
    if (frame_diff == 9'd0) begin
      lrx_pos_dist = {1'b0, word_diff};
    end else if (frame_diff == 9'd1 || frame_diff == 9'd273) begin
      lrx_pos_dist = {1'b0, word_diff + KD_LANE_FRAME_WORDS[LRX_DIST_W-1:0]};
    end else if (frame_diff == 9'd239 || frame_diff == 9'd511) begin
      lrx_pos_dist = {1'b0, word_diff - KD_LANE_FRAME_WORDS[LRX_DIST_W-1:0]};
    end else begin
      lrx_pos_dist = {1'b1, {LRX_DIST_W{1'b0}}};
    end
  end
endfunction

// frame number modulo 20, the rotation of the frame
function automatic [KD_LANE_ID_W-1:0] lrx_mod20;
  input [LRX_FRAME_W-1:0] frame;
  reg [LRX_FRAME_W-1:0] rest;
  integer step;
  begin
    rest = frame;
    for (step = 0; step < 4; step = step + 1) begin
      if (rest >= 8'd160 >> step) begin
        rest = rest - (8'd160 >> step);
      end
    end
    lrx_mod20 = rest[KD_LANE_ID_W-1:0];
  end
endfunction

