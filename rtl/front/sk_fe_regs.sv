// =============================================================================
// sk_fe_regs.sv : APB register file of the job front end
// =============================================================================
module sk_fe_regs (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                          psel,
    input  logic                          penable,
    input  logic                          pwrite,
    input  logic [sk_pkg::APB_ADDR_W-1:0] paddr,
    input  logic [sk_pkg::APB_DATA_W-1:0] pwdata,
    input  logic [                   3:0] pstrb,
    output logic                          pready,
    output logic [sk_pkg::APB_DATA_W-1:0] prdata,
    output logic                          pslverr,

    // block state
    input logic                      block_idle,
    input logic                      ofs_busy,
    input logic [               1:0] bank_valid,
    input logic [               1:0] bank_format,
    input logic [sk_pkg::TIME_W-1:0] time_now,
    input logic [sk_pkg::RING_W-1:0] dring_head,
    input logic [sk_pkg::RING_W-1:0] cring_tail,

    // events
    input logic                                 desc_error,
    input logic                                 cpl_error,
    input logic                                 record_written,
    input sk_pkg::status_t                      record_status,
    input logic            [sk_pkg::ITER_W-1:0] record_iters,
    input logic                                 stray_drained,
    input logic                                 ofs_done,
    input logic                                 decode_busy,

    // ring control
    output logic                      enable,
    output logic                      pair_disable,
    output logic                      fatal,
    output logic                      dring_clear,
    output logic                      cring_clear,
    output logic [sk_pkg::ADDR_W-1:0] dring_base,
    output logic [sk_pkg::RING_W-1:0] dring_size,
    output logic [sk_pkg::RING_W-1:0] dring_tail,
    output logic [sk_pkg::ADDR_W-1:0] cring_base,
    output logic [sk_pkg::RING_W-1:0] cring_size,
    output logic [sk_pkg::RING_W-1:0] cring_head,
    output logic [              31:0] nodata_timeout,

    // offset loader
    output logic                      ofs_start,
    output logic [sk_pkg::ADDR_W-1:0] ofs_addr,
    output logic [              31:0] ofs_crc,
    output logic                      ofs_bank,
    output logic                      ofs_format,

    output logic irq
);
  import sk_pkg::*;

  localparam int DATA_W = APB_DATA_W;
  localparam int ADDR_HI_W = ADDR_W - 32;
  localparam int DRING_LSB = 6;
  localparam int CRING_LSB = 5;
  localparam int OFS_LSB = 5;
  localparam int WORD_LSB = 2;
  localparam int E_MAX_LOG2 = $clog2(E_MAX);

  // CONFIG fields
  localparam int CONFIG_LANES_LSB = 0;
  localparam int CONFIG_ZC_MAX_LSB = 10;
  localparam int CONFIG_E_MAX_LSB = 20;
  localparam logic [DATA_W-1:0] CONFIG_VALUE = (DATA_W'(LANES) << CONFIG_LANES_LSB)
      | (DATA_W'(ZC_MAX) << CONFIG_ZC_MAX_LSB) | (DATA_W'(E_MAX_LOG2) << CONFIG_E_MAX_LSB);

  // ---------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------
  logic [APB_ADDR_W-1:0] reg_addr;
  logic                  access;
  logic                  wr;
  logic                  rd;
  logic [    DATA_W-1:0] byte_mask;
  logic                  mapped;
  logic                  read_only;

  // byte lanes within a word are ignored
  assign reg_addr = {paddr[APB_ADDR_W-1:WORD_LSB], WORD_LSB'(0)};

  assign pready   = rst_n;
  assign access   = rst_n && psel && penable;
  assign wr       = access && pwrite;
  assign rd       = access && !pwrite;

  logic unused_byte_lane;
  assign unused_byte_lane = ^paddr[WORD_LSB-1:0];

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{pstrb[b]}};
    end
  end

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    case (reg_addr)
      REG_ID, REG_CONFIG, REG_VERSION, REG_STATUS, REG_DRING_HEAD, REG_CRING_TAIL, REG_STRAY_COUNT,
          REG_JOB_COUNT, REG_TIME_LO, REG_TIME_HI, REG_DECODE_COUNT, REG_ITER_COUNT,
          REG_ET_COUNT, REG_CRC_FAIL_COUNT, REG_SKIP_COUNT, REG_CAPPED_COUNT,
          REG_BUSY_CYCLES: begin
        read_only = 1'b1;
      end
      REG_CTRL, REG_INT_STATUS, REG_INT_ENABLE, REG_DRING_BASE_LO, REG_DRING_BASE_HI,
          REG_DRING_SIZE, REG_DRING_TAIL, REG_CRING_BASE_LO, REG_CRING_BASE_HI,
          REG_CRING_SIZE, REG_CRING_HEAD, REG_OFS_ADDR_LO, REG_OFS_ADDR_HI, REG_OFS_CRC,
          REG_OFS_CTRL, REG_NODATA_TIMEOUT: begin
        read_only = 1'b0;
      end
      default: begin
        mapped = 1'b0;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------
  logic [INT_BITS-1:0] int_status;
  logic [INT_BITS-1:0] int_enable;
  logic                fatal_desc;
  logic                fatal_cpl;
  logic [  DATA_W-1:0] stray_count;
  logic [  DATA_W-1:0] job_count;
  logic [  DATA_W-1:0] decode_count;
  logic [  DATA_W-1:0] iter_count;
  logic [  DATA_W-1:0] et_count;
  logic [  DATA_W-1:0] crc_fail_count;
  logic [  DATA_W-1:0] skip_count;
  logic [  DATA_W-1:0] capped_count;
  logic [  DATA_W-1:0] busy_cycles;
  logic [  DATA_W-1:0] time_hi_latch;
  logic                ofs_bank_q;
  logic                ofs_format_q;

  // ---------------------------------------------------------------------------
  // Write checks
  // ---------------------------------------------------------------------------
  logic [  DATA_W-1:0] reg_value;
  logic [  DATA_W-1:0] wr_value;
  logic                geometry_reg;
  logic                ring_reset_req;
  logic                count_clear_req;
  logic                ofs_start_req;
  logic                value_error;
  logic                write_error;

  logic [  DATA_W-1:0] strobed;
  logic [  RING_W-1:0] tail_value;
  logic [  RING_W-1:0] head_value;

  // The checks use the written bytes merged with their own register, not the
  // read mux, to keep the address-to-PSLVERR path short.
  assign strobed         = pwdata & byte_mask;
  assign wr_value        = (reg_value & ~byte_mask) | strobed;
  assign tail_value      = (dring_tail & ~byte_mask[RING_W-1:0]) | strobed[RING_W-1:0];
  assign head_value      = (cring_head & ~byte_mask[RING_W-1:0]) | strobed[RING_W-1:0];
  assign ring_reset_req  = strobed[CTRL_RING_RESET];
  assign count_clear_req = strobed[CTRL_COUNT_CLEAR];
  assign ofs_start_req   = strobed[OFS_CTRL_START];

  always_comb begin
    geometry_reg = 1'b0;
    case (reg_addr)
      REG_DRING_BASE_LO, REG_DRING_BASE_HI, REG_DRING_SIZE, REG_CRING_BASE_LO,
          REG_CRING_BASE_HI, REG_CRING_SIZE: begin
        geometry_reg = 1'b1;
      end
      default: begin
        geometry_reg = 1'b0;
      end
    endcase
  end

  always_comb begin
    value_error = 1'b0;
    case (reg_addr)
      REG_DRING_TAIL: begin
        value_error = tail_value >= dring_size;
      end
      REG_CRING_HEAD: begin
        value_error = head_value >= cring_size;
      end
      default: begin
        value_error = 1'b0;
      end
    endcase
  end

  assign write_error = !mapped || read_only || (geometry_reg && !block_idle) || value_error;

  logic wr_ok;
  assign wr_ok   = wr && !write_error;
  // Outside reset pready is 1, so the error needs no reset term.
  assign pslverr = psel && penable && (!mapped || (pwrite && write_error));

  // ---------------------------------------------------------------------------
  // Control and ring registers
  // ---------------------------------------------------------------------------
  logic ring_reset;

  // A ring reset outside idle is dropped, the enable bit is still written.
  assign ring_reset  = wr_ok && reg_addr == REG_CTRL && ring_reset_req && block_idle;
  assign dring_clear = ring_reset || (wr_ok && reg_addr == REG_DRING_SIZE);
  assign cring_clear = ring_reset || (wr_ok && reg_addr == REG_CRING_SIZE);

  logic [ADDR_W-1:DRING_LSB] dring_base_q;
  logic [ADDR_W-1:CRING_LSB] cring_base_q;
  logic [  ADDR_W-1:OFS_LSB] ofs_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable         <= 1'b0;
      pair_disable   <= 1'b0;
      dring_base_q   <= '0;
      dring_size     <= '0;
      dring_tail     <= '0;
      cring_base_q   <= '0;
      cring_size     <= '0;
      cring_head     <= '0;
      nodata_timeout <= '0;
      ofs_addr_q     <= '0;
      ofs_crc        <= '0;
      ofs_bank_q     <= 1'b0;
      ofs_format_q   <= 1'(OFS_FORMAT_0);
      int_enable     <= '0;
    end else begin
      if (dring_clear) begin
        dring_tail <= '0;
      end
      if (cring_clear) begin
        cring_head <= '0;
      end
      if (wr_ok) begin
        case (reg_addr)
          REG_CTRL: begin
            enable       <= wr_value[CTRL_ENABLE];
            pair_disable <= wr_value[CTRL_PAIR_DISABLE];
          end
          REG_INT_ENABLE:     int_enable <= wr_value[INT_BITS-1:0];
          REG_DRING_BASE_LO:  dring_base_q[31:DRING_LSB] <= wr_value[31:DRING_LSB];
          REG_DRING_BASE_HI:  dring_base_q[ADDR_W-1:32] <= wr_value[ADDR_HI_W-1:0];
          REG_DRING_SIZE:     dring_size <= wr_value[RING_W-1:0];
          REG_DRING_TAIL:     dring_tail <= wr_value[RING_W-1:0];
          REG_CRING_BASE_LO:  cring_base_q[31:CRING_LSB] <= wr_value[31:CRING_LSB];
          REG_CRING_BASE_HI:  cring_base_q[ADDR_W-1:32] <= wr_value[ADDR_HI_W-1:0];
          REG_CRING_SIZE:     cring_size <= wr_value[RING_W-1:0];
          REG_CRING_HEAD:     cring_head <= wr_value[RING_W-1:0];
          REG_OFS_ADDR_LO:    ofs_addr_q[31:OFS_LSB] <= wr_value[31:OFS_LSB];
          REG_OFS_ADDR_HI:    ofs_addr_q[ADDR_W-1:32] <= wr_value[ADDR_HI_W-1:0];
          REG_OFS_CRC:        ofs_crc <= wr_value;
          REG_OFS_CTRL: begin
            ofs_bank_q   <= wr_value[OFS_CTRL_BANK];
            ofs_format_q <= wr_value[OFS_CTRL_FORMAT];
          end
          REG_NODATA_TIMEOUT: nodata_timeout <= wr_value;
          default: begin
          end
        endcase
      end
    end
  end

  assign dring_base = {dring_base_q, DRING_LSB'(0)};
  assign cring_base = {cring_base_q, CRING_LSB'(0)};
  assign ofs_addr   = {ofs_addr_q, OFS_LSB'(0)};

  // ---------------------------------------------------------------------------
  // Offset load start
  // ---------------------------------------------------------------------------
  // A start while a load is waiting or running is ignored, and the bank and
  // format of that write are still stored for the next load.
  assign ofs_start  = wr_ok && reg_addr == REG_OFS_CTRL && ofs_start_req && !ofs_busy;
  assign ofs_bank   = ofs_start ? wr_value[OFS_CTRL_BANK] : ofs_bank_q;
  assign ofs_format = ofs_start ? wr_value[OFS_CTRL_FORMAT] : ofs_format_q;

  // ---------------------------------------------------------------------------
  // Status and interrupts
  // ---------------------------------------------------------------------------
  logic [INT_BITS-1:0] int_set;
  logic [INT_BITS-1:0] int_clear;

  always_comb begin
    int_set                 = '0;
    int_set[INT_COMPLETION] = record_written;
    int_set[INT_FATAL]      = desc_error || cpl_error;
    int_set[INT_OFS_DONE]   = ofs_done;
    int_set[INT_STRAY]      = stray_drained;
  end

  assign int_clear = (wr_ok && reg_addr == REG_INT_STATUS) ? INT_BITS'(strobed) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_status    <= '0;
      fatal_desc    <= 1'b0;
      fatal_cpl     <= 1'b0;
      time_hi_latch <= '0;
    end else begin
      int_status <= (int_status & ~int_clear) | int_set;

      if (ring_reset) begin
        fatal_desc <= 1'b0;
        fatal_cpl  <= 1'b0;
      end else begin
        fatal_desc <= fatal_desc || desc_error;
        fatal_cpl  <= fatal_cpl || cpl_error;
      end

      if (rd && reg_addr == REG_TIME_LO) begin
        time_hi_latch <= time_now[63:32];
      end
    end
  end

  assign irq   = rst_n && |(int_status & int_enable);
  assign fatal = fatal_desc || fatal_cpl;

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------
  logic count_clear;
  logic record_decoded;
  logic record_early;
  logic record_crc_fail;
  logic record_skipped;
  logic record_capped;

  // A ring reset leaves the counters alone.
  assign count_clear     = wr_ok && reg_addr == REG_CTRL && count_clear_req;

  assign record_decoded  = record_written && record_status.code == ST_DECODED;
  assign record_skipped  = record_written && record_status.code == ST_DEADLINE;
  assign record_early    = record_written && record_status.flags[FL_EARLY_TERM];
  assign record_crc_fail = record_written && record_status.flags[FL_CRC_FAIL];
  assign record_capped   = record_written && record_status.flags[FL_CAPPED];

  // An event in the cycle of a clear counts after it. The event and the clear
  // select after the adder, which keeps the late response and APB decode off
  // the carry chain.
  function automatic logic [DATA_W-1:0] counted(input logic clear, input logic hit,
                                                input logic [DATA_W-1:0] value,
                                                input logic [DATA_W-1:0] step);
    if (clear) begin
      return hit ? step : '0;
    end
    return hit ? value + step : value;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stray_count    <= '0;
      job_count      <= '0;
      decode_count   <= '0;
      iter_count     <= '0;
      et_count       <= '0;
      crc_fail_count <= '0;
      skip_count     <= '0;
      capped_count   <= '0;
      busy_cycles    <= '0;
    end else begin
      stray_count    <= counted(count_clear, stray_drained, stray_count, DATA_W'(1));
      job_count      <= counted(count_clear, record_written, job_count, DATA_W'(1));
      decode_count   <= counted(count_clear, record_decoded, decode_count, DATA_W'(1));
      iter_count     <= counted(count_clear, record_decoded, iter_count, DATA_W'(record_iters));
      et_count       <= counted(count_clear, record_early, et_count, DATA_W'(1));
      crc_fail_count <= counted(count_clear, record_crc_fail, crc_fail_count, DATA_W'(1));
      skip_count     <= counted(count_clear, record_skipped, skip_count, DATA_W'(1));
      capped_count   <= counted(count_clear, record_capped, capped_count, DATA_W'(1));
      busy_cycles    <= counted(count_clear, decode_busy, busy_cycles, DATA_W'(1));
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic [DATA_W-1:0] status_word;
  logic [DATA_W-1:0] ctrl_word;
  logic [DATA_W-1:0] ofs_ctrl_word;

  always_comb begin
    status_word                    = '0;
    status_word[STAT_IDLE]         = block_idle;
    status_word[STAT_FATAL]        = fatal;
    status_word[STAT_OFS_BUSY]     = ofs_busy;
    status_word[STAT_BANK0_VALID]  = bank_valid[0];
    status_word[STAT_BANK1_VALID]  = bank_valid[1];
    status_word[STAT_BANK0_FORMAT] = bank_format[0];
    status_word[STAT_BANK1_FORMAT] = bank_format[1];
    status_word[STAT_FATAL_DESC]   = fatal_desc;
    status_word[STAT_FATAL_CPL]    = fatal_cpl;
  end

  always_comb begin
    ctrl_word                    = '0;
    ctrl_word[CTRL_ENABLE]       = enable;
    ctrl_word[CTRL_PAIR_DISABLE] = pair_disable;
  end

  always_comb begin
    ofs_ctrl_word                  = '0;
    ofs_ctrl_word[OFS_CTRL_BANK]   = ofs_bank_q;
    ofs_ctrl_word[OFS_CTRL_FORMAT] = ofs_format_q;
  end

  always_comb begin
    reg_value = '0;
    case (reg_addr)
      REG_ID:             reg_value = ID_VALUE;
      REG_CONFIG:         reg_value = CONFIG_VALUE;
      REG_VERSION:        reg_value = VERSION_VALUE;
      REG_CTRL:           reg_value = ctrl_word;
      REG_STATUS:         reg_value = status_word;
      REG_INT_STATUS:     reg_value = 32'(int_status);
      REG_INT_ENABLE:     reg_value = 32'(int_enable);
      REG_DRING_BASE_LO:  reg_value = dring_base[31:0];
      REG_DRING_BASE_HI:  reg_value = 32'(dring_base[ADDR_W-1:32]);
      REG_DRING_SIZE:     reg_value = 32'(dring_size);
      REG_DRING_TAIL:     reg_value = 32'(dring_tail);
      REG_DRING_HEAD:     reg_value = 32'(dring_head);
      REG_CRING_BASE_LO:  reg_value = cring_base[31:0];
      REG_CRING_BASE_HI:  reg_value = 32'(cring_base[ADDR_W-1:32]);
      REG_CRING_SIZE:     reg_value = 32'(cring_size);
      REG_CRING_HEAD:     reg_value = 32'(cring_head);
      REG_CRING_TAIL:     reg_value = 32'(cring_tail);
      REG_OFS_ADDR_LO:    reg_value = ofs_addr[31:0];
      REG_OFS_ADDR_HI:    reg_value = 32'(ofs_addr[ADDR_W-1:32]);
      REG_OFS_CRC:        reg_value = ofs_crc;
      REG_OFS_CTRL:       reg_value = ofs_ctrl_word;
      REG_NODATA_TIMEOUT: reg_value = nodata_timeout;
      REG_STRAY_COUNT:    reg_value = stray_count;
      REG_JOB_COUNT:      reg_value = job_count;
      REG_DECODE_COUNT:   reg_value = decode_count;
      REG_ITER_COUNT:     reg_value = iter_count;
      REG_ET_COUNT:       reg_value = et_count;
      REG_CRC_FAIL_COUNT: reg_value = crc_fail_count;
      REG_SKIP_COUNT:     reg_value = skip_count;
      REG_CAPPED_COUNT:   reg_value = capped_count;
      REG_BUSY_CYCLES:    reg_value = busy_cycles;
      REG_TIME_LO:        reg_value = time_now[31:0];
      REG_TIME_HI:        reg_value = time_hi_latch;
      default:            reg_value = '0;
    endcase
  end

  assign prdata = rd ? reg_value : '0;

endmodule
