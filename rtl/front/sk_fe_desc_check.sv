// =============================================================================
// sk_fe_desc_check.sv : descriptor field checks and derived job fields
// =============================================================================
module sk_fe_desc_check (
    input logic clk,
    input logic rst_n,

    input  logic                      raw_valid,
    output logic                      raw_ready,
    input  logic [sk_pkg::DESC_W-1:0] raw_desc,
    input  logic [sk_pkg::RING_W-1:0] ring_index,

    output logic         job_valid,
    output sk_pkg::job_t job,
    output logic         busy
);
  import sk_pkg::*;
  import sk_sched_pkg::NUM_ZC;
  import sk_sched_pkg::ZC_LIST;
  import sk_sched_pkg::ZC_SET;

  localparam int QUOT_W = 6;
  localparam int PROD_W = NCB_W + QUOT_W;
  localparam int NCOL_BG1 = 66;
  localparam int NCOL_BG2 = 50;
  localparam int KB_BG1 = 22;
  localparam int KB_BG2 = 10;
  localparam int GEOM_W = 16;
  localparam int PART_MIN_BITS = 8;

  typedef enum logic [1:0] {
    S_IDLE,
    S_CHECK,
    S_QUOTIENT,
    S_PUSH
  } state_e;

  state_e              state;

  // ---------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------
  desc_t               desc;
  logic   [RING_W-1:0] index_q;

  assign raw_ready = state == S_IDLE;
  assign busy      = state != S_IDLE;

  always_ff @(posedge clk) begin
    if (raw_valid && raw_ready) begin
      desc    <= desc_unpack(raw_desc);
      index_q <= ring_index;
    end
  end

  // ---------------------------------------------------------------------------
  // Field checks
  // ---------------------------------------------------------------------------
  logic              zc_listed;
  logic [ SET_W-1:0] zc_set;
  logic [GEOM_W-1:0] k_full;
  logic [GEOM_W-1:0] k_punct;
  logic [GEOM_W-1:0] n_full;
  logic              qm_ok;
  logic              e_ok;
  logic              ncb_ok;
  logic              filler_ok;
  logic              iter_ok;
  logic              addr_ok;
  logic              trace_ok;
  logic              zc_ok;
  logic              levels_ok;
  logic              mode_ok;
  logic              fields_ok;
  logic [       4:0] digit_sum;
  logic [       2:0] mod3_sum;

  always_comb begin
    zc_listed = 1'b0;
    zc_set    = '0;
    for (int i = 0; i < NUM_ZC; i++) begin
      if (desc.zc == ZC_LIST[i]) begin
        zc_listed = 1'b1;
        zc_set    = ZC_SET[i];
      end
    end
  end

  // Constant multiples of Zc, all within 16 bits for Zc <= 384
  always_comb begin
    if (!desc.bg) begin
      k_full  = GEOM_W'(desc.zc) * GEOM_W'(KB_BG1);
      k_punct = GEOM_W'(desc.zc) * GEOM_W'(KB_BG1 - 2);
      n_full  = GEOM_W'(desc.zc) * GEOM_W'(NCOL_BG1);
    end else begin
      k_full  = GEOM_W'(desc.zc) * GEOM_W'(KB_BG2);
      k_punct = GEOM_W'(desc.zc) * GEOM_W'(KB_BG2 - 2);
      n_full  = GEOM_W'(desc.zc) * GEOM_W'(NCOL_BG2);
    end
  end

  // E mod 3 from base-4 digit sums, since 4 = 1 mod 3
  function automatic logic [2:0] mod3_small(input logic [4:0] value);
    logic [2:0] reduced;
    reduced = 3'(value[1:0]) + 3'(value[3:2]) + 3'(value[4]);
    if (reduced >= 3'd6) begin
      return reduced - 3'd6;
    end else if (reduced >= 3'd3) begin
      return reduced - 3'd3;
    end
    return reduced;
  endfunction

  always_comb begin
    digit_sum = '0;
    for (int d = 0; d < E_W / 2; d++) begin
      digit_sum = digit_sum + 5'(desc.e[2*d+:2]);
    end
    mod3_sum = mod3_small(digit_sum);
  end

  always_comb begin
    case (desc.qm)
      4'd1:    qm_ok = 1'b1;
      4'd2:    qm_ok = 1'b1;
      4'd4:    qm_ok = 1'b1;
      4'd6:    qm_ok = 1'b1;
      4'd8:    qm_ok = 1'b1;
      default: qm_ok = 1'b0;
    endcase
  end

  always_comb begin
    e_ok = desc.e != '0 && 32'(desc.e) <= E_MAX;
    case (desc.qm)
      4'd2:    e_ok = e_ok && desc.e[0] == 1'b0;
      4'd4:    e_ok = e_ok && desc.e[1:0] == 2'b0;
      4'd6:    e_ok = e_ok && desc.e[0] == 1'b0 && mod3_sum == '0;
      4'd8:    e_ok = e_ok && desc.e[2:0] == 3'b0;
      default: e_ok = e_ok;
    endcase
  end

  assign zc_ok = zc_listed && 32'(desc.zc) <= ZC_MAX;
  assign ncb_ok = desc.ncb > k_punct && desc.ncb <= n_full;
  assign filler_ok = desc.filler < k_punct;
  assign iter_ok   = desc.min_iter != '0 && desc.min_iter <= desc.max_iter
      && 32'(desc.max_iter) <= ITER_MAX;
  assign addr_ok = desc.sb_addr[8:0] == '0;

  // trace area of a traced job, dw12 and dw13 ignored otherwise
  assign trace_ok = !desc.trace || desc.trace_addr[TRACE_ALIGN_W-1:0] == '0;

  // level table of the 4-bit format
  assign levels_ok = desc.sb_format == SB_FORMAT_BYTE || sb_levels_valid(desc.sb_levels);

  // A stored job takes no packet, so qm and e are not checked for it, and it
  // must not ask for a new buffer.
  assign mode_ok = desc.stored ? !desc.new_data : qm_ok && e_ok;

  assign fields_ok = zc_ok && mode_ok && ncb_ok && filler_ok && iter_ok && addr_ok && levels_ok
      && trace_ok;

  // ---------------------------------------------------------------------------
  // k0 quotient, one bit a cycle
  // ---------------------------------------------------------------------------
  // q = floor(c * Ncb / (ncol * Zc)) with q <= 56, found by restoring
  // comparison against q * ncol * Zc from the top bit down.
  logic [QUOT_W-1:0] rv_factor;
  logic [PROD_W-1:0] dividend;
  logic [PROD_W-1:0] divisor;
  logic [PROD_W-1:0] quot_times_divisor;
  logic [PROD_W-1:0] trial;
  logic [ POS_W-1:0] k0_acc;
  logic [       2:0] bit_index;
  logic              desc_ok;
  logic [ SET_W-1:0] zc_set_q;
  logic [  KP_W-1:0] kprime_q;

  always_comb begin
    case ({
      desc.bg, desc.rv
    })
      3'b0_01: rv_factor = 6'd17;
      3'b0_10: rv_factor = 6'd33;
      3'b0_11: rv_factor = 6'd56;
      3'b1_01: rv_factor = 6'd13;
      3'b1_10: rv_factor = 6'd25;
      3'b1_11: rv_factor = 6'd43;
      default: rv_factor = 6'd0;
    endcase
  end

  assign trial = quot_times_divisor + (divisor << bit_index);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= S_IDLE;
      bit_index <= '0;
    end else begin
      case (state)
        S_IDLE: begin
          if (raw_valid) begin
            state <= S_CHECK;
          end
        end
        S_CHECK: begin
          state     <= S_QUOTIENT;
          bit_index <= 3'(QUOT_W - 1);
        end
        S_QUOTIENT: begin
          if (bit_index == '0) begin
            state <= S_PUSH;
          end else begin
            bit_index <= bit_index - 1'b1;
          end
        end
        S_PUSH: begin
          state <= S_IDLE;
        end
        default: begin
          state <= S_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state)
      S_CHECK: begin
        desc_ok            <= fields_ok;
        dividend           <= PROD_W'(rv_factor) * PROD_W'(desc.ncb);
        divisor            <= PROD_W'(n_full);
        quot_times_divisor <= '0;
        k0_acc             <= '0;
        zc_set_q           <= zc_set;
        kprime_q           <= KP_W'(k_full - desc.filler);
      end
      S_QUOTIENT: begin
        if (trial <= dividend) begin
          quot_times_divisor <= trial;
          k0_acc <= k0_acc + (POS_W'(desc.zc) << bit_index);
        end
      end
      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Transport-block rules of a marked job
  // ---------------------------------------------------------------------------
  // The rules read kprime_q, so they are taken during the quotient steps and
  // stay off the path of the check cycle.
  logic            tb_multi;
  logic [KP_W-1:0] cb_crc_bits;
  logic [KP_W-1:0] tb_crc_bits;
  logic [KP_W-1:0] part_bits;
  logic            tb_count_ok;
  logic            tb_crc_ok;
  logic            tb_bytes_ok;
  logic            tb_length_ok;
  logic            tb_ok;

  assign tb_multi = desc.cb_count > CB_W'(1);
  assign cb_crc_bits = tb_cb_crc_length(desc.cb_count);
  assign tb_crc_bits = tb_crc_length(desc.cb_count, desc.crc_type);
  assign part_bits = kprime_q - cb_crc_bits;

  assign tb_count_ok = desc.cb_index < desc.cb_count;
  assign tb_crc_ok = tb_multi ? desc.crc_type == CRC_24B
      : desc.crc_type == CRC_24A || desc.crc_type == CRC_16;
  assign tb_bytes_ok = part_bits[2:0] == '0;
  assign tb_length_ok = kprime_q >= cb_crc_bits && part_bits >= tb_crc_bits + KP_W'(PART_MIN_BITS);

  always_ff @(posedge clk) begin
    if (state == S_QUOTIENT) begin
      tb_ok <= !desc.tb_mark || (tb_count_ok && tb_crc_ok && tb_bytes_ok && tb_length_ok);
    end
  end

  // ---------------------------------------------------------------------------
  // Job token
  // ---------------------------------------------------------------------------
  assign job_valid = state == S_PUSH;

  always_comb begin
    job             = '0;
    job.desc        = desc;
    job.ring_index  = index_q;
    job.k0          = k0_acc;
    job.zc_set      = zc_set_q;
    job.kprime      = kprime_q;
    job.status.code = (desc_ok && tb_ok) ? ST_DECODED : ST_INVALID;
  end

endmodule
