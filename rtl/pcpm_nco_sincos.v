// ============================================================================
// pcpm_nco_sincos.v : quarter-wave sine and cosine table
// ============================================================================

`default_nettype none

module pcpm_nco_sincos (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 7:0] nco_phase_s0,
    output reg  [15:0] nco_cos_s2,
    output reg  [15:0] nco_sin_s2
);

  // Entry k is round(32767 sin((k + 0.5) 2 pi / 256)). The half-step offset
  // makes the quarter symmetric, so no 65th entry is needed.
  function [14:0] quarter_sine;
    input [5:0] index;
    begin
      case (index)
        6'd0: quarter_sine = 15'd402;
        6'd1: quarter_sine = 15'd1206;
        6'd2: quarter_sine = 15'd2009;
        6'd3: quarter_sine = 15'd2811;
        6'd4: quarter_sine = 15'd3612;
        6'd5: quarter_sine = 15'd4410;
        6'd6: quarter_sine = 15'd5205;
        6'd7: quarter_sine = 15'd5998;
        6'd8: quarter_sine = 15'd6786;
        6'd9: quarter_sine = 15'd7571;
        6'd10: quarter_sine = 15'd8351;
        6'd11: quarter_sine = 15'd9126;
        6'd12: quarter_sine = 15'd9896;
        6'd13: quarter_sine = 15'd10659;
        6'd14: quarter_sine = 15'd11417;
        6'd15: quarter_sine = 15'd12167;
        6'd16: quarter_sine = 15'd12910;
        6'd17: quarter_sine = 15'd13645;
        6'd18: quarter_sine = 15'd14372;
        6'd19: quarter_sine = 15'd15090;
        6'd20: quarter_sine = 15'd15800;
        6'd21: quarter_sine = 15'd16499;
        6'd22: quarter_sine = 15'd17189;
        6'd23: quarter_sine = 15'd17869;
        6'd24: quarter_sine = 15'd18537;
        6'd25: quarter_sine = 15'd19195;
        6'd26: quarter_sine = 15'd19841;
        6'd27: quarter_sine = 15'd20475;
        6'd28: quarter_sine = 15'd21096;
        6'd29: quarter_sine = 15'd21705;
        6'd30: quarter_sine = 15'd22301;
        6'd31: quarter_sine = 15'd22884;
        6'd32: quarter_sine = 15'd23452;
        6'd33: quarter_sine = 15'd24007;
        6'd34: quarter_sine = 15'd24547;
        6'd35: quarter_sine = 15'd25072;
        6'd36: quarter_sine = 15'd25582;
        6'd37: quarter_sine = 15'd26077;
        6'd38: quarter_sine = 15'd26556;
        6'd39: quarter_sine = 15'd27019;
        6'd40: quarter_sine = 15'd27466;
        6'd41: quarter_sine = 15'd27896;
        6'd42: quarter_sine = 15'd28310;
        6'd43: quarter_sine = 15'd28706;
        6'd44: quarter_sine = 15'd29085;
        6'd45: quarter_sine = 15'd29447;
        6'd46: quarter_sine = 15'd29791;
        6'd47: quarter_sine = 15'd30117;
        6'd48: quarter_sine = 15'd30424;
        6'd49: quarter_sine = 15'd30714;
        6'd50: quarter_sine = 15'd30985;
        6'd51: quarter_sine = 15'd31237;
        6'd52: quarter_sine = 15'd31470;
        6'd53: quarter_sine = 15'd31685;
        6'd54: quarter_sine = 15'd31880;
        6'd55: quarter_sine = 15'd32057;
        6'd56: quarter_sine = 15'd32213;
        6'd57: quarter_sine = 15'd32351;
        6'd58: quarter_sine = 15'd32469;
        6'd59: quarter_sine = 15'd32567;
        6'd60: quarter_sine = 15'd32646;
        6'd61: quarter_sine = 15'd32705;
        6'd62: quarter_sine = 15'd32745;
        6'd63: quarter_sine = 15'd32765;
        default: quarter_sine = 15'd0;
      endcase
    end
  endfunction

  // ==========================================================================
  // Table read
  // ==========================================================================
  wire [ 1:0] nco_quadrant_s0 = nco_phase_s0[7:6];
  wire [ 5:0] nco_index_s0 = nco_phase_s0[5:0];

  reg  [14:0] nco_mag_fwd_s1;
  reg  [14:0] nco_mag_rev_s1;
  reg  [ 1:0] nco_quadrant_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_mag_fwd_s1  <= 15'd0;
      nco_mag_rev_s1  <= 15'd0;
      nco_quadrant_s1 <= 2'd0;
    end else begin
      nco_mag_fwd_s1  <= quarter_sine(nco_index_s0);
      nco_mag_rev_s1  <= quarter_sine(~nco_index_s0);
      nco_quadrant_s1 <= nco_quadrant_s0;
    end
  end

  // ==========================================================================
  // Quadrant fold
  // ==========================================================================
  wire [15:0] nco_pos_fwd_s1 = {1'b0, nco_mag_fwd_s1};
  wire [15:0] nco_pos_rev_s1 = {1'b0, nco_mag_rev_s1};
  wire [15:0] nco_neg_fwd_s1 = 16'd0 - nco_pos_fwd_s1;
  wire [15:0] nco_neg_rev_s1 = 16'd0 - nco_pos_rev_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_cos_s2 <= 16'd0;
      nco_sin_s2 <= 16'd0;
    end else begin
      case (nco_quadrant_s1)
        2'd0: begin
          nco_cos_s2 <= nco_pos_rev_s1;
          nco_sin_s2 <= nco_pos_fwd_s1;
        end
        2'd1: begin
          nco_cos_s2 <= nco_neg_fwd_s1;
          nco_sin_s2 <= nco_pos_rev_s1;
        end
        2'd2: begin
          nco_cos_s2 <= nco_neg_rev_s1;
          nco_sin_s2 <= nco_neg_fwd_s1;
        end
        default: begin
          nco_cos_s2 <= nco_pos_fwd_s1;
          nco_sin_s2 <= nco_neg_rev_s1;
        end
      endcase
    end
  end

endmodule

`default_nettype wire
