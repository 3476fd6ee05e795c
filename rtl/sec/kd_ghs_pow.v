// Hash key store and the powers of H that the GHASH merge needs, per key slot.
// A new H is stored at once and an iterative multiplier, 8 bits of y a cycle,
// then fills H^2..H^16, the eleven AAD weights above H^15233 and the weighted
// length block. A slot is ready when its table is complete. Tables are made one
// at a time, taking turns when both slots wait.
module kd_ghs_pow (
    clk,
    rst_n,
    zeroize,
    hkey_valid,
    hkey_slot,
    hkey,
    slot_ready,
    powers
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kd_sec.vh"
  `include "kd_aes.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire zeroize;
  input wire hkey_valid;
  input wire hkey_slot;
  input wire [KD_BLK_W-1:0] hkey;
  output reg [KD_SLOTS-1:0] slot_ready;
  output reg [KD_SLOTS*KD_GHS_PWRS*KD_BLK_W-1:0] powers;

  localparam DIGIT = 8;
  localparam STEPS = KD_BLK_W / DIGIT;
  localparam integer LAST_STEP_I = STEPS - 1;
  localparam integer LAST_SMALL_I = KD_GHS_SMALL - 1;
  localparam integer FIRST_BIT_I = KD_GHS_EXP_TOP - 1;
  localparam integer LAST_BIG_I = KD_GHS_BIG - 1;
  localparam [3:0] LAST_STEP = LAST_STEP_I[3:0];
  localparam [3:0] LAST_SMALL = LAST_SMALL_I[3:0];
  localparam [3:0] FIRST_BIT = FIRST_BIT_I[3:0];
  localparam [3:0] LAST_BIG = LAST_BIG_I[3:0];
  localparam [KD_BLK_W-1:0] REDUCE = {8'hE1, 120'd0};
  localparam [63:0] AAD_BITS = KD_GHS_AAD_BITS;
  localparam [63:0] CT_BITS = KD_GHS_CT_BITS;
  localparam [KD_BLK_W-1:0] LEN_BLOCK = {AAD_BITS, CT_BITS};

  localparam [2:0] PH_SMALL = 3'd0;
  localparam [2:0] PH_SQUARE = 3'd1;
  localparam [2:0] PH_TIMES_H = 3'd2;
  localparam [2:0] PH_BIG = 3'd3;
  localparam [2:0] PH_LEN = 3'd4;

  reg [KD_SLOTS-1:0] ghs_pending;
  reg ghs_busy;
  reg ghs_slot;
  reg [2:0] ghs_phase;
  reg [3:0] ghs_count;
  reg [KD_BLK_W-1:0] ghs_h;
  reg [KD_BLK_W-1:0] ghs_x;

  reg ghs_run;
  reg [3:0] ghs_step;
  reg [KD_BLK_W-1:0] ghs_mul_z;
  reg [KD_BLK_W-1:0] ghs_mul_x;
  reg [KD_BLK_W-1:0] ghs_mul_y;
  reg [KD_BLK_W-1:0] ghs_mul_z_next;
  reg [KD_BLK_W-1:0] ghs_mul_x_next;

  wire ghs_done = ghs_run && ghs_step == LAST_STEP;
  // With both slots waiting, the slot not served last goes first. A slot reloaded faster than
  // its table takes would otherwise keep the other slot waiting for ever.
  wire ghs_next_slot = (&ghs_pending) ? !ghs_slot : ghs_pending[1];
  wire ghs_restart = hkey_valid && ghs_busy && hkey_slot == ghs_slot;
  wire [KD_GHS_POWER_W-1:0] ghs_dest;
  wire ghs_write = ghs_done && (ghs_phase == PH_SMALL || ghs_phase == PH_BIG ||
                                ghs_phase == PH_LEN);

  assign ghs_dest = (ghs_phase == PH_SMALL) ? {1'b0, ghs_count} :
      (ghs_phase == PH_BIG) ? KD_GHS_SMALL[KD_GHS_POWER_W-1:0] + {1'b0, ghs_count} :
      KD_GHS_POWER_LEN[KD_GHS_POWER_W-1:0];

  integer bit_index;
  integer slot;
  integer index;

  // one digit of the iterative multiply
  always @(*) begin
    ghs_mul_z_next = ghs_mul_z;
    ghs_mul_x_next = ghs_mul_x;
    for (bit_index = 0; bit_index < DIGIT; bit_index = bit_index + 1) begin
      if (ghs_mul_y[KD_BLK_W-1-bit_index]) begin
        ghs_mul_z_next = ghs_mul_z_next ^ ghs_mul_x_next;
      end
      ghs_mul_x_next = (ghs_mul_x_next >> 1) ^ (ghs_mul_x_next[0] ? REDUCE : {KD_BLK_W{1'b0}});
    end
  end

  // sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghs_pending   <= {KD_SLOTS{1'b0}};
      ghs_busy   <= 1'b0;
      ghs_slot   <= 1'b0;
      ghs_phase  <= PH_SMALL;
      ghs_count  <= 4'd0;
      ghs_run    <= 1'b0;
      ghs_step   <= 4'd0;
      slot_ready <= {KD_SLOTS{1'b0}};
    end else if (zeroize) begin
      ghs_pending   <= {KD_SLOTS{1'b0}};
      ghs_busy   <= 1'b0;
      ghs_run    <= 1'b0;
      slot_ready <= {KD_SLOTS{1'b0}};
    end else begin
      if (ghs_run) begin
        ghs_step <= ghs_step + 4'd1;
      end

      if (!ghs_busy && |ghs_pending && !hkey_valid) begin
        ghs_busy                   <= 1'b1;
        ghs_slot                   <= ghs_next_slot;
        ghs_pending[ghs_next_slot] <= 1'b0;
        ghs_phase                  <= PH_SMALL;
        ghs_count                  <= 4'd1;
        ghs_run                    <= 1'b0;
      end else if (ghs_busy && !ghs_run) begin
        ghs_run  <= 1'b1;
        ghs_step <= 4'd0;
      end else if (ghs_done) begin
        ghs_run <= 1'b0;
        case (ghs_phase)
          PH_SMALL: begin
            if (ghs_count == LAST_SMALL) begin
              ghs_phase <= PH_SQUARE;
              ghs_count <= FIRST_BIT;
            end else begin
              ghs_count <= ghs_count + 4'd1;
            end
          end
          PH_SQUARE: begin
            if (KD_GHS_EXP[ghs_count]) begin
              ghs_phase <= PH_TIMES_H;
            end else if (ghs_count == 4'd0) begin
              ghs_phase <= PH_BIG;
              ghs_count <= LAST_BIG;
            end else begin
              ghs_count <= ghs_count - 4'd1;
            end
          end
          PH_TIMES_H: begin
            if (ghs_count == 4'd0) begin
              ghs_phase <= PH_BIG;
              ghs_count <= LAST_BIG;
            end else begin
              ghs_phase <= PH_SQUARE;
              ghs_count <= ghs_count - 4'd1;
            end
          end
          PH_BIG: begin
            if (ghs_count == 4'd0) begin
              ghs_phase <= PH_LEN;
            end else begin
              ghs_count <= ghs_count - 4'd1;
            end
          end
          default: begin
            ghs_busy             <= 1'b0;
            slot_ready[ghs_slot] <= 1'b1;
          end
        endcase
      end

      if (hkey_valid) begin
        slot_ready[hkey_slot]  <= 1'b0;
        ghs_pending[hkey_slot] <= 1'b1;
      end
      if (ghs_restart) begin
        ghs_busy <= 1'b0;
        ghs_run  <= 1'b0;
      end
    end
  end

  // operands and working value, cleared with the table because they hold powers of H
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghs_h     <= {KD_BLK_W{1'b0}};
      ghs_x     <= {KD_BLK_W{1'b0}};
      ghs_mul_z <= {KD_BLK_W{1'b0}};
      ghs_mul_x <= {KD_BLK_W{1'b0}};
      ghs_mul_y <= {KD_BLK_W{1'b0}};
    end else if (zeroize) begin
      ghs_h     <= {KD_BLK_W{1'b0}};
      ghs_x     <= {KD_BLK_W{1'b0}};
      ghs_mul_z <= {KD_BLK_W{1'b0}};
      ghs_mul_x <= {KD_BLK_W{1'b0}};
      ghs_mul_y <= {KD_BLK_W{1'b0}};
    end else if (!ghs_busy && |ghs_pending && !hkey_valid) begin
      ghs_h <= powers[(ghs_next_slot*KD_GHS_PWRS)*KD_BLK_W+:KD_BLK_W];
      ghs_x <= powers[(ghs_next_slot*KD_GHS_PWRS)*KD_BLK_W+:KD_BLK_W];
    end else if (ghs_busy && !ghs_run) begin
      ghs_mul_z <= {KD_BLK_W{1'b0}};
      ghs_mul_x <= (ghs_phase == PH_LEN) ? LEN_BLOCK : ghs_x;
      ghs_mul_y <= (ghs_phase == PH_SQUARE) ? ghs_x : ghs_h;
    end else if (ghs_run) begin
      ghs_mul_z <= ghs_mul_z_next;
      ghs_mul_x <= ghs_mul_x_next;
      ghs_mul_y <= ghs_mul_y << DIGIT;
      if (ghs_done) begin
        ghs_x <= (ghs_phase == PH_SMALL && ghs_count == LAST_SMALL) ? ghs_h : ghs_mul_z_next;
      end
    end
  end

  // power table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      powers <= {KD_SLOTS * KD_GHS_PWRS * KD_BLK_W{1'b0}};
    end else if (zeroize) begin
      powers <= {KD_SLOTS * KD_GHS_PWRS * KD_BLK_W{1'b0}};
    end else begin
      for (slot = 0; slot < KD_SLOTS; slot = slot + 1) begin
        for (index = 0; index < KD_GHS_PWRS; index = index + 1) begin
          if (hkey_valid && hkey_slot == slot[0] && index == 0) begin
            powers[(slot*KD_GHS_PWRS+index)*KD_BLK_W+:KD_BLK_W] <= hkey;
          end else if (ghs_write && !ghs_restart && ghs_slot == slot[0] && ghs_dest == index[KD_GHS_POWER_W-1:0]) begin
            powers[(slot*KD_GHS_PWRS+index)*KD_BLK_W+:KD_BLK_W] <= ghs_mul_z_next;
          end
        end
      end
    end
  end

endmodule
