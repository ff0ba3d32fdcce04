// =============================================================================
// tb_front_end.sv : job front end with arbiter and AXI memory model
// =============================================================================
`timescale 1ns / 1ps

module tb_front_end;
  import sk_pkg::*;

  localparam int WATCHDOG = 200000;

  // ---------------------------------------------------------------------------
  // Memory map of the test
  // ---------------------------------------------------------------------------
  localparam longint unsigned DRING_BASE = 40'h12_3400_1000;
  localparam longint unsigned CRING_BASE = 40'h12_3400_8000;
  localparam longint unsigned OFS_BASE = 40'h05_0000_0000;
  localparam int DRING_SIZE = 16;
  localparam int QUEUE_DEPTH = 8;
  localparam int CRING_SIZE = 4;

  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;

  logic                  s_llr_tvalid;
  logic                  s_llr_tready;
  logic [ IN_DATA_W-1:0] s_llr_tdata;
  logic [   IN_ID_W-1:0] s_llr_tid;
  logic                  s_llr_tlast;

  logic [    TIME_W-1:0] time_now;
  logic                  pipe_busy;
  logic                  axi_outstanding;
  logic                  pair_disable;
  logic                  irq;
  logic                  decode_busy;

  sk_axi_if desc_axi ();
  sk_axi_if ofs_axi ();
  sk_axi_if soft_axi ();
  sk_axi_if cpl_axi ();
  sk_axi_if mem_axi ();
  sk_job_if job_out ();
  sk_job_if done_in ();
  sk_beat_if beat_out ();
  sk_trace_if done_trace ();
  sk_ofs_load_if ofs_load ();

  sk_front_end u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (3'b000),
      .pready         (pready),
      .prdata         (prdata),
      .pslverr        (pslverr),
      .s_llr_tvalid   (s_llr_tvalid),
      .s_llr_tready   (s_llr_tready),
      .s_llr_tdata    (s_llr_tdata),
      .s_llr_tid      (s_llr_tid),
      .s_llr_tlast    (s_llr_tlast),
      .time_now       (time_now),
      .pipe_busy      (pipe_busy),
      .axi_outstanding(axi_outstanding),
      .desc_axi       (desc_axi),
      .ofs_axi        (ofs_axi),
      .cpl_axi        (cpl_axi),
      .job_out        (job_out),
      .beat_out       (beat_out),
      .done_in        (done_in),
      .done_trace     (done_trace),
      .decode_busy    (decode_busy),
      .ofs_load       (ofs_load),
      .pair_disable   (pair_disable),
      .irq            (irq)
  );

  sk_axi_arbiter u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .desc_axi   (desc_axi),
      .ofs_axi    (ofs_axi),
      .soft_axi   (soft_axi),
      .cpl_axi    (cpl_axi),
      .mem_axi    (mem_axi),
      .outstanding(axi_outstanding)
  );

  // ---------------------------------------------------------------------------
  // Cycle count, time and watchdog
  // ---------------------------------------------------------------------------
  int cycle;
  int errors;
  int tokens_checked;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      time_now <= 64'h0000_0001_2345_6789;
    end else begin
      time_now <= time_now + 1;
    end
  end

  initial begin
    cycle = 0;
    wait (cycle == WATCHDOG);
    $display("watchdog expired at cycle %0d", cycle);
    $display(
        "tokens %0d beats %0d tvalid %0d tid %0d tready %0d head %0d tail %0d state %0d count %0d",
        tokens.size(), beats.size(), s_llr_tvalid, s_llr_tid, s_llr_tready, u_dut.dring_head,
        u_dut.dring_tail, u_dut.u_matcher.state, u_dut.u_matcher.count);
    $display("TEST FAILED");
    $finish;
  end

  task automatic fail(input string what);
    $display("cycle %0d: %s", cycle, what);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // AXI memory model: random ready, latency 2 to 40 cycles, injected errors
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned beat;
    int              len;
    int              id;
    int              due;
    int              done;
  } burst_t;

  typedef struct {
    int              id;
    int              resp;
    int              due;
    longint unsigned beat;
    int              len;
  } bresp_t;

  logic   [AXI_DATA_W-1:0] mem               [longint unsigned];
  bit                      read_fault        [longint unsigned];
  bit                      write_fault       [longint unsigned];
  int                      mem_ready_pct;
  int                      latency_max;

  burst_t                  read_q            [$];
  burst_t                  write_q           [$];
  bresp_t                  bresp_q           [$];
  bit                      write_burst_fault;
  int                      cpl_writes;

  // Extra response latency of the burst starting at a beat, used once. While
  // b_hold is set no response is offered, and b_force offers the next one
  // without the random wait. While w_hold is set no write beat is taken.
  int                      b_extra           [longint unsigned];
  bit                      b_hold;
  bit                      b_force;
  bit                      w_hold;

  function automatic int latency();
    return $urandom_range(latency_max, 2);
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      read_q.delete();
      write_q.delete();
      bresp_q.delete();
      write_burst_fault = 1'b0;
      mem_axi.arready <= 1'b0;
      mem_axi.awready <= 1'b0;
      mem_axi.wready  <= 1'b0;
      mem_axi.rvalid  <= 1'b0;
      mem_axi.bvalid  <= 1'b0;
    end else begin
      burst_t rb;
      burst_t wb;

      // address channels
      if (mem_axi.arvalid && mem_axi.arready) begin
        rb.beat = mem_axi.araddr >> 5;
        rb.len  = int'(mem_axi.arlen) + 1;
        rb.id   = int'(mem_axi.arid);
        rb.due  = cycle + latency();
        rb.done = 0;
        if (((mem_axi.araddr & 40'hFFF) + rb.len * 32) > 4096) begin
          fail("read burst crosses 4 KiB");
        end
        read_q.push_back(rb);
      end
      if (mem_axi.awvalid && mem_axi.awready) begin
        wb.beat = mem_axi.awaddr >> 5;
        wb.len  = int'(mem_axi.awlen) + 1;
        wb.id   = int'(mem_axi.awid);
        wb.due  = 0;
        wb.done = 0;
        write_q.push_back(wb);
      end

      // read data
      if (mem_axi.rvalid && mem_axi.rready) begin
        read_q[0].done++;
        if (read_q[0].done == read_q[0].len) begin
          void'(read_q.pop_front());
        end
      end
      if (read_q.size() != 0 && cycle >= read_q[0].due && (mem_axi.rvalid || chance(80))) begin
        longint unsigned beat;
        beat = read_q[0].beat + longint'(read_q[0].done);
        mem_axi.rvalid <= 1'b1;
        mem_axi.rid    <= AXI_ID_W'(read_q[0].id);
        mem_axi.rdata  <= mem.exists(beat) ? mem[beat] : '0;
        mem_axi.rresp  <= read_fault.exists(beat) ? RESP_SLVERR : AXI_RESP_OKAY;
        mem_axi.rlast  <= read_q[0].done == read_q[0].len - 1;
      end else begin
        mem_axi.rvalid <= 1'b0;
      end

      // write data
      if (mem_axi.wvalid && mem_axi.wready) begin
        longint unsigned beat;
        beat = write_q[0].beat + longint'(write_q[0].done);
        if (!mem.exists(beat)) begin
          mem[beat] = '0;
        end
        for (int b = 0; b < AXI_STRB_W; b++) begin
          if (mem_axi.wstrb[b]) begin
            mem[beat][8*b+:8] = mem_axi.wdata[8*b+:8];
          end
        end
        if (write_fault.exists(beat)) begin
          write_burst_fault = 1'b1;
        end
        if (write_q[0].id == int'(AXI_ID_CPL)) begin
          cpl_writes++;
        end
        write_q[0].done++;
        if (mem_axi.wlast != (write_q[0].done == write_q[0].len)) begin
          fail("WLAST does not match the burst length");
        end
        if (mem_axi.wlast) begin
          bresp_t br;
          br.id   = write_q[0].id;
          br.resp = write_burst_fault ? int'(RESP_SLVERR) : int'(AXI_RESP_OKAY);
          br.due  = cycle + latency();
          br.beat = write_q[0].beat;
          br.len  = write_q[0].len;
          if (b_extra.exists(br.beat)) begin
            br.due += b_extra[br.beat];
            b_extra.delete(br.beat);
          end
          bresp_q.push_back(br);
          write_burst_fault = 1'b0;
          void'(write_q.pop_front());
        end
      end

      // write response
      if (mem_axi.bvalid && mem_axi.bready) begin
        void'(bresp_q.pop_front());
      end
      if (bresp_q.size() != 0 && cycle >= bresp_q[0].due && !b_hold
          && (mem_axi.bvalid || b_force || chance(
              80
          ))) begin
        mem_axi.bvalid <= 1'b1;
        mem_axi.bid    <= AXI_ID_W'(bresp_q[0].id);
        mem_axi.bresp  <= 2'(bresp_q[0].resp);
      end else begin
        mem_axi.bvalid <= 1'b0;
      end

      mem_axi.arready <= chance(mem_ready_pct);
      mem_axi.awready <= chance(mem_ready_pct);
      mem_axi.wready  <= write_q.size() != 0 && !w_hold && chance(mem_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // First write address after reset
  // ---------------------------------------------------------------------------
  int first_aw_id;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_aw_id <= -1;
    end else if (mem_axi.awvalid && first_aw_id < 0) begin
      first_aw_id <= int'(mem_axi.awid);
    end
  end

  // ---------------------------------------------------------------------------
  // Soft-buffer requester model: write bursts, then read-back of idle slots
  // ---------------------------------------------------------------------------
  localparam longint unsigned SOFT_BASE = 40'h07_0000_0000;
  localparam int SOFT_SLOTS = 8;

  typedef struct {
    int slot;
    int len;
    int sent;
  } soft_burst_t;

  bit                           soft_enable;
  int                           soft_written_beats[SOFT_SLOTS];
  int                           soft_busy         [SOFT_SLOTS];
  logic        [AXI_DATA_W-1:0] soft_shadow       [SOFT_SLOTS] [BURST_MAX];
  soft_burst_t                  soft_w_q          [         $];
  int                           soft_b_q          [         $];
  soft_burst_t                  soft_r_q          [         $];
  int                           soft_r_beat;
  int                           soft_reads;
  int                           soft_writes;

  function automatic logic [AXI_DATA_W-1:0] soft_data(input int slot, input int beat);
    return {8{$urandom()}} ^ AXI_DATA_W'({slot, beat});
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      soft_w_q.delete();
      soft_b_q.delete();
      soft_r_q.delete();
      soft_r_beat = 0;
      foreach (soft_busy[i]) soft_busy[i] = 0;
      foreach (soft_written_beats[i]) soft_written_beats[i] = 0;
      soft_axi.awvalid <= 1'b0;
      soft_axi.arvalid <= 1'b0;
      soft_axi.wvalid  <= 1'b0;
      soft_axi.bready  <= 1'b0;
      soft_axi.rready  <= 1'b0;
    end else begin
      // responses, routed to this requester only
      if (soft_axi.bvalid && soft_axi.bready) begin
        if (soft_b_q.size() == 0 || soft_axi.bid != AXI_ID_SOFT) begin
          fail("unexpected write response at the soft-buffer port");
        end else begin
          soft_busy[soft_b_q.pop_front()]--;
          soft_writes++;
        end
      end
      if (soft_axi.rvalid && soft_axi.rready) begin
        if (soft_r_q.size() == 0 || soft_axi.rid != AXI_ID_SOFT) begin
          fail("unexpected read data at the soft-buffer port");
        end else begin
          if (soft_axi.rdata !== soft_shadow[soft_r_q[0].slot][soft_r_beat]
              || soft_axi.rresp !== AXI_RESP_OKAY
              || soft_axi.rlast !== (soft_r_beat == soft_r_q[0].len - 1)) begin
            fail($sformatf(
                 "soft-buffer read slot %0d beat %0d differs, data %h expected %h",
                 soft_r_q[0].slot,
                 soft_r_beat,
                 soft_axi.rdata,
                 soft_shadow[soft_r_q[0].slot][soft_r_beat]
                 ));
          end
          soft_r_beat++;
          if (soft_r_beat == soft_r_q[0].len) begin
            soft_busy[soft_r_q[0].slot]--;
            void'(soft_r_q.pop_front());
            soft_r_beat = 0;
            soft_reads++;
          end
        end
      end

      // write data of presented bursts, in order
      if (soft_axi.wvalid && soft_axi.wready) begin
        soft_shadow[soft_w_q[0].slot][soft_w_q[0].sent] = soft_axi.wdata;
        soft_w_q[0].sent++;
        if (soft_w_q[0].sent == soft_w_q[0].len) begin
          void'(soft_w_q.pop_front());
        end
      end
      if (soft_w_q.size() != 0 && (soft_axi.wvalid || chance(70))) begin
        if (!soft_axi.wvalid || soft_axi.wready) begin
          soft_axi.wdata <= soft_data(soft_w_q[0].slot, soft_w_q[0].sent);
        end
        soft_axi.wvalid <= 1'b1;
        soft_axi.wstrb  <= '1;
        soft_axi.wlast  <= soft_w_q[0].sent == soft_w_q[0].len - 1;
      end else begin
        soft_axi.wvalid <= 1'b0;
      end

      // new write address on an idle slot
      if (soft_axi.awvalid && soft_axi.awready) begin
        soft_axi.awvalid <= 1'b0;
      end else if (!soft_axi.awvalid && soft_enable && chance(5)) begin
        int          slot;
        soft_burst_t burst;
        slot = $urandom_range(SOFT_SLOTS - 1, 0);
        if (soft_busy[slot] == 0) begin
          burst.slot = slot;
          burst.len  = $urandom_range(BURST_MAX, 1);
          burst.sent = 0;
          soft_busy[slot]++;
          if (burst.len > soft_written_beats[slot]) begin
            soft_written_beats[slot] = burst.len;
          end
          soft_w_q.push_back(burst);
          soft_b_q.push_back(slot);
          soft_axi.awvalid <= 1'b1;
          soft_axi.awid    <= AXI_ID_SOFT;
          soft_axi.awaddr  <= SOFT_BASE + 512 * slot;
          soft_axi.awlen   <= AXI_LEN_W'(burst.len - 1);
        end
      end

      // read back a slot with no write in flight
      // Reads stay within the beats written so far, because the shadow holds
      // nothing past them and the memory model returns zero there.
      if (soft_axi.arvalid && soft_axi.arready) begin
        soft_axi.arvalid <= 1'b0;
      end else if (!soft_axi.arvalid && soft_enable && chance(5)) begin
        int          slot;
        soft_burst_t burst;
        slot = $urandom_range(SOFT_SLOTS - 1, 0);
        if (soft_busy[slot] == 0 && soft_written_beats[slot] != 0) begin
          burst.slot = slot;
          burst.len  = $urandom_range(soft_written_beats[slot], 1);
          burst.sent = 0;
          soft_busy[slot]++;
          soft_r_q.push_back(burst);
          soft_axi.arvalid <= 1'b1;
          soft_axi.arid    <= AXI_ID_SOFT;
          soft_axi.araddr  <= SOFT_BASE + 512 * slot;
          soft_axi.arlen   <= AXI_LEN_W'(burst.len - 1);
        end
      end

      soft_axi.bready <= chance(80);
      soft_axi.rready <= chance(80);
    end
  end

  // ---------------------------------------------------------------------------
  // Rate recovery side: job tokens and beats
  // ---------------------------------------------------------------------------
  job_t                 tokens           [$];
  int                   token_cycle      [$];
  job_t                 in_pipe          [$];
  int                   last_token_cycle;
  logic [IN_DATA_W-1:0] beats            [$];
  bit                   beat_lasts       [$];
  bit                   rr_take_jobs;
  int                   beat_ready_pct;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_out.ready  <= 1'b0;
      beat_out.ready <= 1'b0;
    end else begin
      if (job_out.valid && job_out.ready) begin
        tokens.push_back(job_out.job);
        token_cycle.push_back(cycle);
        in_pipe.push_back(job_out.job);
      end
      if (beat_out.valid && beat_out.ready) begin
        beats.push_back(beat_out.data);
        beat_lasts.push_back(beat_out.last);
      end
      job_out.ready  <= rr_take_jobs;
      beat_out.ready <= chance(beat_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Offset bank side
  // ---------------------------------------------------------------------------
  // Grant after a random wait. The target bank turns invalid at the grant and
  // valid, with the load's format, when the load ends with a CRC match.
  logic [COEF_WORD_W-1:0] ofs_words            [COEF_WORDS];
  int                     ofs_word_count;
  int                     ofs_done_count;
  bit                     ofs_ok;
  bit                     ofs_granted;
  bit                     ofs_req_bank;
  bit                     ofs_req_format;
  int                     ofs_grant_cycle;
  int                     ofs_last_write_cycle;
  int                     ofs_load_cycles;
  logic [            1:0] bank_valid_model;
  logic [            1:0] bank_format_model;

  assign ofs_load.bank_valid  = bank_valid_model;
  assign ofs_load.bank_format = bank_format_model;

  always @(posedge clk) begin
    if (!rst_n) begin
      ofs_load.grant <= 1'b0;
      ofs_granted = 1'b0;
      bank_valid_model  <= 2'b00;
      bank_format_model <= 2'b00;
    end else begin
      if (ofs_load.req && ofs_load.grant) begin
        ofs_granted     = 1'b1;
        ofs_req_bank    = ofs_load.req_bank;
        ofs_req_format  = ofs_load.req_format;
        ofs_grant_cycle = cycle;
        bank_valid_model[ofs_load.req_bank]  <= 1'b0;
        bank_format_model[ofs_load.req_bank] <= 1'b0;
      end
      if (ofs_load.wr_valid) begin
        if (!ofs_granted) begin
          fail("offset write before grant");
        end
        if (int'(ofs_load.wr_addr) != ofs_word_count) begin
          fail($sformatf("offset word address %0d, expected %0d", ofs_load.wr_addr, ofs_word_count
               ));
        end
        if (int'(ofs_load.wr_addr) < COEF_WORDS) begin
          ofs_words[ofs_load.wr_addr] = ofs_load.wr_data;
        end
        ofs_word_count++;
        ofs_last_write_cycle = cycle;
      end
      if (ofs_load.done) begin
        if (!ofs_granted) begin
          fail("offset load done without a grant");
        end
        ofs_done_count++;
        ofs_ok          = ofs_load.ok;
        ofs_granted     = 1'b0;
        ofs_load_cycles = cycle - ofs_grant_cycle;
        if (ofs_load.ok) begin
          bank_valid_model[ofs_req_bank]  <= 1'b1;
          bank_format_model[ofs_req_bank] <= ofs_req_format;
        end
      end
      ofs_load.grant <= ofs_load.req && !ofs_load.grant && chance(20);
    end
  end

  // Offset image reads: every burst within 512 bytes and following the last
  // one, counted per load
  bit              ofs_track;
  longint unsigned ofs_next_read;
  int              ofs_beats_requested;
  int              ofs_beats_read;

  always @(posedge clk) begin
    if (rst_n && ofs_track) begin
      if (mem_axi.arvalid && mem_axi.arready && mem_axi.arid == AXI_ID_OFS) begin
        if (mem_axi.araddr != ofs_next_read) begin
          fail($sformatf("offset burst at %h, expected %h", mem_axi.araddr, ofs_next_read));
        end
        if ((mem_axi.araddr % 512) + (longint'(mem_axi.arlen) + 1) * 32 > 512) begin
          fail($sformatf(
               "offset burst at %h of %0d beats crosses 512 bytes",
               mem_axi.araddr,
               int'(mem_axi.arlen) + 1
               ));
        end
        ofs_next_read = mem_axi.araddr + (longint'(mem_axi.arlen) + 1) * 32;
        ofs_beats_requested += int'(mem_axi.arlen) + 1;
      end
      if (mem_axi.rvalid && mem_axi.rready && mem_axi.rid == AXI_ID_OFS) begin
        ofs_beats_read++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  semaphore apb_lock = new(1);
  int       apb_cycle;

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit error);
    apb_lock.get();
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= write ? strb : 4'b0000;
    @(posedge clk);
    penable <= 1'b1;
    do begin
      @(posedge clk);
    end while (!pready);
    apb_cycle = cycle;
    rdata = prdata;
    error = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
    apb_lock.put();
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_error = 1'b0, input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit          error;
    apb_access(1'b1, addr, data, strb, unused, error);
    if (error != expect_error) begin
      fail($sformatf("write %03h = %08h: PSLVERR %0d, expected %0d", addr, data, error, expect_error
           ));
    end
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    bit error;
    apb_access(1'b0, addr, '0, 4'h0, data, error);
    if (error != expect_error) begin
      fail($sformatf("read %03h: PSLVERR %0d, expected %0d", addr, error, expect_error));
    end
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) != (expected & mask)) begin
      fail($sformatf("read %03h = %08h, expected %08h (mask %08h)", addr, data, expected, mask));
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Descriptor fields and the reference checks
  // ---------------------------------------------------------------------------
  typedef struct {
    int              job_id;
    int              bg;
    int              new_data;
    int              stored;
    int              et_enable;
    int              crc_type;
    int              qm;
    int              rv;
    int              ofs_bank;
    int              zc;
    int              filler;
    int              e;
    int              ncb;
    int              min_iter;
    int              max_iter;
    int              llr_scale;
    longint unsigned sb_addr;
    longint unsigned deadline;
    int              tb_mark;
    int              tb_context;
    int              cb_index;
    int              cb_count;
    int unsigned     dw5_reserved;
    int              sb_format;
    int              level[1:7];
    int unsigned     dw10_reserved;
    int unsigned     dw11_reserved;
    int              trace;
    longint unsigned trace_addr;
    int unsigned     dw13_reserved;
  } fields_t;

  // dw5 bits outside tb_mark, tb_context, cb_index and cb_count
  localparam int unsigned DW5_RESERVED = 32'hFF00_00CE;

  // dw10 and dw11 bits outside sb_format and the levels L1 to L7
  localparam int unsigned DW10_RESERVED = 32'hE0E0_E0FE;
  localparam int unsigned DW11_RESERVED = 32'hE0E0_E0E0;
  localparam int LEVEL_MAX = 31;

  // dw13 bits above trace_addr[39:32]
  localparam int unsigned DW13_RESERVED = 32'hFFFF_FF00;

  // Trace areas of the test, 128 bytes each
  localparam longint unsigned TRACE_BASE = 40'h0B_0000_0000;
  localparam int TRACE_AREAS = 256;
  localparam int TRACE_AREA_BYTES = 128;

  // Lifting sizes a * 2^j <= 384 with set index of a
  function automatic int zc_set_of(input int zc);
    /* verilator no_inline_task */
    int a_values[8] = '{2, 3, 5, 7, 9, 11, 13, 15};
    for (int set = 0; set < 8; set++) begin
      for (int j = 0; j < 8; j++) begin
        if (a_values[set] * (1 << j) == zc && zc <= 384) begin
          return set;
        end
      end
    end
    return -1;
  endfunction

  function automatic bit ref_base_valid(input fields_t f);
    int k_punct;
    int n_full;
    k_punct = (f.bg == 0) ? 20 * f.zc : 8 * f.zc;
    n_full  = (f.bg == 0) ? 66 * f.zc : 50 * f.zc;
    if (zc_set_of(f.zc) < 0 || f.zc > ZC_MAX) return 0;
    if (f.stored != 0) begin
      if (f.new_data != 0) return 0;
    end else begin
      if (!(f.qm inside {1, 2, 4, 6, 8})) return 0;
      if (f.e < 1 || f.e > E_MAX || f.e % f.qm != 0) return 0;
    end
    if (!(f.ncb > k_punct && f.ncb <= n_full)) return 0;
    if (f.filler >= k_punct) return 0;
    if (f.min_iter < 1 || f.min_iter > f.max_iter || f.max_iter > 32) return 0;
    if (f.sb_addr % 512 != 0) return 0;
    if (f.trace != 0 && f.trace_addr % TRACE_AREA_BYTES != 0) return 0;
    return 1;
  endfunction

  function automatic int ref_kprime(input fields_t f);
    return ((f.bg == 0) ? 22 : 10) * f.zc - f.filler;
  endfunction

  // Rules of a codeblock r of a TB of C codeblocks, with L the codeblock CRC
  // and L_TB the TB CRC length
  function automatic bit ref_tb_valid(input fields_t f);
    int cb_crc;
    int tb_crc;
    cb_crc = (f.cb_count > 1) ? 24 : 0;
    tb_crc = (f.cb_count == 1 && f.crc_type == 3) ? 16 : 24;
    if (f.cb_count < 1 || f.cb_index >= f.cb_count) return 0;
    if (f.cb_count > 1 && f.crc_type != 2) return 0;
    if (f.cb_count == 1 && !(f.crc_type inside {1, 3})) return 0;
    if ((ref_kprime(f) - cb_crc) % 8 != 0) return 0;
    if (ref_kprime(f) - cb_crc - tb_crc < 8) return 0;
    return 1;
  endfunction

  // A 4-bit job needs 0 < L1 < L2 < ... < L7. The byte format ignores the
  // level bits.
  function automatic bit ref_levels_valid(input fields_t f);
    int below;
    if (f.sb_format == 0) return 1;
    below = 0;
    for (int i = 1; i <= 7; i++) begin
      if (f.level[i] <= below) return 0;
      below = f.level[i];
    end
    return 1;
  endfunction

  function automatic bit ref_valid(input fields_t f);
    return ref_base_valid(f) && (f.tb_mark == 0 || ref_tb_valid(f)) && ref_levels_valid(f);
  endfunction

  function automatic int ref_k0(input fields_t f);
    int factor[2][4] = '{'{0, 17, 33, 56}, '{0, 13, 25, 43}};
    int ncol;
    ncol = (f.bg == 0) ? 66 : 50;
    return ((factor[f.bg][f.rv] * f.ncb) / (ncol * f.zc)) * f.zc;
  endfunction

  function automatic logic [DESC_W-1:0] desc_image(input fields_t f);
    logic [DESC_W-1:0] raw;
    raw          = '0;
    raw[15:0]    = 16'(f.job_id);
    raw[16]      = f.bg[0];
    raw[17]      = f.new_data[0];
    raw[22]      = f.stored[0];
    raw[18]      = f.et_enable[0];
    raw[21:20]   = 2'(f.crc_type);
    raw[27:24]   = 4'(f.qm);
    raw[29:28]   = 2'(f.rv);
    raw[31]      = f.ofs_bank[0];
    raw[40:32]   = 9'(f.zc);
    raw[63:48]   = 16'(f.filler);
    raw[79:64]   = 16'(f.e);
    raw[111:96]  = 16'(f.ncb);
    raw[133:128] = 6'(f.min_iter);
    raw[141:136] = 6'(f.max_iter);
    raw[151:144] = 8'(f.llr_scale);
    raw[231:192] = 40'(f.sb_addr);
    raw[319:256] = f.deadline;
    raw[191:160] = f.dw5_reserved & DW5_RESERVED;
    raw[160]     = f.tb_mark[0];
    raw[165:164] = 2'(f.tb_context);
    raw[175:168] = 8'(f.cb_index);
    raw[183:176] = 8'(f.cb_count);
    raw[351:320] = f.dw10_reserved & DW10_RESERVED;
    raw[383:352] = f.dw11_reserved & DW11_RESERVED;
    raw[320]     = f.sb_format[0];
    for (int i = 1; i <= 7; i++) begin
      raw[320+8*i+:5] = 5'(f.level[i]);
    end
    raw[23]      = f.trace[0];
    raw[415:384] = 32'(f.trace_addr);
    raw[447:416] = (f.dw13_reserved & DW13_RESERVED) | 32'(f.trace_addr >> 32);
    return raw;
  endfunction

  // ---------------------------------------------------------------------------
  // Soft-buffer format and level tables
  // ---------------------------------------------------------------------------
  // 4-bit format with seven distinct levels from 1 to 31 in rising order
  function automatic fields_t random_table(input fields_t f);
    int pool[$];
    for (int value = 1; value <= LEVEL_MAX; value++) pool.push_back(value);
    pool.shuffle();
    pool = pool[0:6];
    pool.sort();
    f.sb_format = 1;
    for (int i = 1; i <= 7; i++) f.level[i] = pool[i-1];
    return f;
  endfunction

  // 4-bit format with L_i = first + step * (i - 1)
  function automatic fields_t even_table(input fields_t f, input int first, input int step);
    f.sb_format = 1;
    for (int i = 1; i <= 7; i++) f.level[i] = first + step * (i - 1);
    return f;
  endfunction

  // Byte format with any value in the level bits
  function automatic fields_t byte_levels(input fields_t f);
    f.sb_format = 0;
    for (int i = 1; i <= 7; i++) f.level[i] = $urandom_range(LEVEL_MAX, 0);
    return f;
  endfunction

  // One table rule broken alone on a rising table: L1 = 0 (pair 0), L_pair =
  // L_pair+1, or L_pair > L_pair+1 by swapping the two
  localparam int BREAK_ZERO = 0;
  localparam int BREAK_EQUAL = 1;
  localparam int BREAK_SWAP = 2;

  function automatic fields_t break_table(input fields_t f, input int kind, input int pair);
    int held;
    unique case (kind)
      BREAK_ZERO:  f.level[1] = 0;
      BREAK_EQUAL: f.level[pair+1] = f.level[pair];
      default: begin
        held            = f.level[pair];
        f.level[pair]   = f.level[pair+1];
        f.level[pair+1] = held;
      end
    endcase
    return f;
  endfunction

  function automatic fields_t random_break_table(input fields_t f);
    f = random_table(f);
    return break_table(f, $urandom_range(BREAK_SWAP, BREAK_ZERO), $urandom_range(6, 1));
  endfunction

  // Unmarked, with random values in every other dw5 bit
  function automatic fields_t garble_dw5(input fields_t f);
    f.tb_mark      = 0;
    f.tb_context   = $urandom_range(3, 0);
    f.cb_index     = $urandom_range(255, 0);
    f.cb_count     = $urandom_range(255, 0);
    f.dw5_reserved = $urandom();
    return f;
  endfunction

  // next free trace area
  int trace_next;

  function automatic longint unsigned trace_area();
    longint unsigned addr;
    addr       = TRACE_BASE + TRACE_AREA_BYTES * trace_next;
    trace_next = (trace_next + 1) % TRACE_AREAS;
    return addr;
  endfunction

  function automatic fields_t random_fields(input int job_id);
    /* verilator no_inline_task */
    fields_t f;
    int      zcs     [$];
    int      qms     [5] = '{1, 2, 4, 6, 8};
    int      k_punct;
    int      n_full;
    for (int zc = 2; zc <= ZC_MAX; zc++) begin
      if (zc_set_of(zc) >= 0) zcs.push_back(zc);
    end
    f.job_id       = job_id;
    f.bg           = $urandom_range(1, 0);
    f.zc           = zcs[$urandom_range(zcs.size()-1, 0)];
    f.qm           = qms[$urandom_range(4, 0)];
    f.e            = f.qm * $urandom_range(E_MAX / f.qm, 1);
    f.rv           = $urandom_range(3, 0);
    k_punct        = (f.bg == 0) ? 20 * f.zc : 8 * f.zc;
    n_full         = (f.bg == 0) ? 66 * f.zc : 50 * f.zc;
    f.ncb          = chance(50) ? n_full : $urandom_range(n_full, k_punct + 1);
    f.filler       = chance(30) ? 0 : $urandom_range(k_punct - 1, 0);
    f.max_iter     = $urandom_range(32, 1);
    f.min_iter     = $urandom_range(f.max_iter, 1);
    f.new_data     = $urandom_range(1, 0);
    f.stored       = 0;
    f.et_enable    = $urandom_range(1, 0);
    f.crc_type     = $urandom_range(3, 0);
    f.ofs_bank     = $urandom_range(1, 0);
    f.llr_scale    = $urandom_range(255, 0);
    f.sb_addr      = longint'($urandom_range(32'hFFFF, 0)) << 9;
    f.deadline     = {$urandom(), $urandom()};
    f.tb_mark      = 0;
    f.tb_context   = 0;
    f.cb_index     = 0;
    f.cb_count     = 0;
    f.dw5_reserved = 0;
    if (chance(50)) f = garble_dw5(f);
    f.dw10_reserved = chance(30) ? $urandom() : 0;
    f.dw11_reserved = chance(30) ? $urandom() : 0;
    if (chance(50)) begin
      f = random_table(f);
    end else begin
      f = byte_levels(f);
      if (chance(50)) foreach (f.level[i]) f.level[i] = 0;
    end
    f.trace         = 0;
    f.trace_addr    = chance(30) ? {$urandom(), $urandom()} & 40'hFF_FFFF_FFFF : 0;
    f.dw13_reserved = chance(30) ? $urandom() : 0;
    return f;
  endfunction

  // Marks a job as codeblock r of C, with crc_type and a K' that meet the TB
  // rules. A Zc too small for them leaves the job as it was.
  function automatic fields_t random_tb(input fields_t f);
    int count;
    int crc;
    int k_full;
    int least;
    int first;
    int kprime;
    count  = chance(30) ? 1 : $urandom_range(255, 2);
    crc    = (count > 1) ? 2 : (chance(50) ? 1 : 3);
    k_full = ((f.bg == 0) ? 22 : 10) * f.zc;
    least  = (count > 1) ? 56 : ((crc == 3) ? 24 : 32);
    if (least <= 2 * f.zc) least = 2 * f.zc + 1;
    first = (least + 7) / 8 * 8;
    if (first > k_full) return f;
    kprime         = first + 8 * $urandom_range((k_full - first) / 8, 0);
    f.filler       = k_full - kprime;
    f.crc_type     = crc;
    f.tb_mark      = 1;
    f.tb_context   = $urandom_range(3, 0);
    f.cb_count     = count;
    f.cb_index     = $urandom_range(count - 1, 0);
    f.dw5_reserved = chance(30) ? $urandom() : 0;
    return f;
  endfunction

  // Disturbs one TB field of a marked job; the result may still be valid
  function automatic fields_t disturb_tb(input fields_t f);
    int field;
    field = $urandom_range(4, 0);
    unique case (field)
      0:       f.cb_index = $urandom_range(255, f.cb_count);
      1:       f.cb_count = $urandom_range(2, 0);
      2:       f.crc_type = $urandom_range(3, 0);
      3:       f.filler = f.filler + $urandom_range(7, 1);
      default: f.filler = f.filler + 8 * $urandom_range(4, 1);
    endcase
    return f;
  endfunction

  // one field broken at a time, each against the rule it violates
  function automatic fields_t break_field(input fields_t f, input int rule);
    int k_punct;
    int n_full;
    k_punct = (f.bg == 0) ? 20 * f.zc : 8 * f.zc;
    n_full  = (f.bg == 0) ? 66 * f.zc : 50 * f.zc;
    unique case (rule)
      0:       f.zc = 17;
      // a listed size above the build's ZC_MAX, with every other field valid for it
      1: begin
        f.zc     = 384;
        f.ncb    = ((f.bg == 0) ? 66 : 50) * 384;
        f.filler = 0;
      end
      2:       f.qm = 3;
      3:       f.e = 0;
      4:       f.e = E_MAX + f.qm;
      5: begin
        f.qm = 6;
        f.e  = 6 * $urandom_range(E_MAX / 6 - 1, 1) + 2;
      end
      6:       f.ncb = k_punct;
      7:       f.ncb = n_full + 1;
      8:       f.filler = k_punct;
      9:       f.min_iter = 0;
      10: begin
        f.min_iter = 5;
        f.max_iter = 4;
      end
      11: begin
        f.min_iter = 1;
        f.max_iter = 33;
      end
      12:      f.sb_addr = f.sb_addr + 64;
      13:      f = random_break_table(f);
      14: begin
        f.trace      = 1;
        f.trace_addr = trace_area() + $urandom_range(TRACE_AREA_BYTES - 1, 1);
      end
      default: f.qm = 0;
    endcase
    return f;
  endfunction

  localparam int RULES = 16;

  // ---------------------------------------------------------------------------
  // Host ring operations
  // ---------------------------------------------------------------------------
  int      dring_tail;
  fields_t posted     [$];

  task automatic post_descriptor(input fields_t f, input bit doorbell = 1'b1);
    logic [DESC_W-1:0] raw;
    longint unsigned beat;
    raw         = desc_image(f);
    beat        = (DRING_BASE + 64 * dring_tail) >> 5;
    mem[beat]   = raw[255:0];
    mem[beat+1] = raw[511:256];
    dring_tail  = (dring_tail + 1) % DRING_SIZE;
    posted.push_back(f);
    if (doorbell) begin
      reg_write(REG_DRING_TAIL, dring_tail);
    end
  endtask

  task automatic wait_head(input int head, input int limit = 2000);
    logic [31:0] data;
    int          polls;
    polls = 0;
    do begin
      reg_read(REG_DRING_HEAD, data);
      polls++;
    end while (int'(data) != head && polls < limit);
    if (int'(data) != head) begin
      fail($sformatf("DRING_HEAD stays %0d, expected %0d", data, head));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stream source
  // ---------------------------------------------------------------------------
  logic [IN_DATA_W-1:0] sent_beats[$];

  function automatic logic [IN_DATA_W-1:0] beat_pattern(input int tid, input int index);
    logic [IN_DATA_W-1:0] data;
    for (int w = 0; w < IN_DATA_W / 32; w++) begin
      data[32*w+:32] = {16'(tid), 8'(index), 8'(w)} ^ $urandom();
    end
    return data;
  endfunction

  task automatic send_packet(input int tid, input int count, input bit record = 1'b1);
    for (int index = 0; index < count; index++) begin
      logic [IN_DATA_W-1:0] data;
      data = beat_pattern(tid, index);
      while (chance(
          20
      )) begin
        s_llr_tvalid <= 1'b0;
        @(posedge clk);
      end
      s_llr_tvalid <= 1'b1;
      s_llr_tid    <= 16'(tid);
      s_llr_tdata  <= data;
      s_llr_tlast  <= index == count - 1;
      do begin
        @(posedge clk);
      end while (!s_llr_tready);
      if (record) begin
        sent_beats.push_back(data);
      end
    end
    // One idle cycle between packets, so that no two writes of TVALID fall
    // into one time step.
    s_llr_tvalid <= 1'b0;
    s_llr_tlast  <= 1'b0;
    @(posedge clk);
  endtask

  // A one-beat packet whose TVALID and TID change between clock edges. Ready
  // must hold its value until the next edge, because the block has no path
  // from a stream input to s_llr_tready.
  task automatic send_beat_between_edges(input int tid);
    logic ready;
    @(negedge clk);
    ready        = s_llr_tready;
    s_llr_tdata  = beat_pattern(tid, 0);
    s_llr_tlast  = 1'b1;
    s_llr_tid    = 16'(tid + 1);
    s_llr_tvalid = 1'b1;
    #0.2;
    if (s_llr_tready !== ready) fail("s_llr_tready follows s_llr_tvalid between edges");
    s_llr_tid = 16'(tid);
    #0.2;
    if (s_llr_tready !== ready) fail("s_llr_tready follows s_llr_tid between edges");
    s_llr_tvalid = 1'b0;
    #0.2;
    if (s_llr_tready !== ready) fail("s_llr_tready follows s_llr_tvalid between edges");
    s_llr_tvalid = 1'b1;
    do begin
      @(posedge clk);
    end while (!s_llr_tready);
    s_llr_tvalid <= 1'b0;
    s_llr_tlast  <= 1'b0;
    @(posedge clk);
  endtask

  function automatic int packet_beats(input fields_t f);
    return (f.e + 31) / 32;
  endfunction

  // ---------------------------------------------------------------------------
  // Token checks
  // ---------------------------------------------------------------------------
  task automatic expect_token(input fields_t f, input int ring_index, input status_code_e code);
    job_t job;
    int   waited;
    waited = 0;
    while (tokens.size() == 0 && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    if (tokens.size() == 0) begin
      fail($sformatf("no token for job %0d", f.job_id));
      return;
    end
    job = tokens.pop_front();
    last_token_cycle = token_cycle.pop_front();
    tokens_checked++;
    if (int'(job.desc.job_id) != f.job_id || job.status.code != code
        || int'(job.ring_index) != ring_index || job.status.flags != '0) begin
      fail($sformatf(
           "token job %0d code %0d ring %0d, expected job %0d code %0d ring %0d",
           job.desc.job_id,
           job.status.code,
           job.ring_index,
           f.job_id,
           code,
           ring_index
           ));
      return;
    end
    if (job.desc != desc_unpack(desc_image(f))) begin
      fail($sformatf("job %0d descriptor fields differ", f.job_id));
    end
    if (int'(job.desc.tb_mark) != f.tb_mark || int'(job.desc.tb_context) != f.tb_context
        || int'(job.desc.cb_index) != f.cb_index || int'(job.desc.cb_count) != f.cb_count) begin
      fail($sformatf(
           "job %0d: TB fields %0d %0d %0d %0d, expected %0d %0d %0d %0d",
           f.job_id,
           job.desc.tb_mark,
           job.desc.tb_context,
           job.desc.cb_index,
           job.desc.cb_count,
           f.tb_mark,
           f.tb_context,
           f.cb_index,
           f.cb_count
           ));
    end
    if (int'(job.desc.sb_format) != f.sb_format) begin
      fail($sformatf(
           "job %0d: sb_format %0d, expected %0d", f.job_id, job.desc.sb_format, f.sb_format));
    end
    for (int i = 1; i <= 7; i++) begin
      if (int'(job.desc.sb_levels[i]) != f.level[i]) begin
        fail($sformatf(
             "job %0d: L%0d %0d, expected %0d", f.job_id, i, job.desc.sb_levels[i], f.level[i]));
      end
    end
    if (ref_valid(f)) begin
      if (int'(job.k0) != ref_k0(
              f
          ) || int'(job.zc_set) != zc_set_of(
              f.zc
          ) || int'(job.kprime) != ((f.bg == 0) ? 22 : 10) * f.zc - f.filler) begin
        fail($sformatf(
             "job %0d: k0 %0d set %0d kprime %0d, expected %0d %0d %0d",
             f.job_id,
             job.k0,
             job.zc_set,
             job.kprime,
             ref_k0(
                 f
             ),
             zc_set_of(
                 f.zc
             ),
             ((f.bg == 0) ? 22 : 10) * f.zc - f.filler
             ));
      end
    end
  endtask

  task automatic expect_beats();
    int waited;
    waited = 0;
    while (beats.size() < sent_beats.size() && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    if (beats.size() != sent_beats.size()) begin
      fail($sformatf("%0d beats forwarded, expected %0d", beats.size(), sent_beats.size()));
    end else begin
      for (int i = 0; i < beats.size(); i++) begin
        if (beats[i] != sent_beats[i] || beat_lasts[i] != (i == beats.size() - 1)) begin
          fail($sformatf("forwarded beat %0d differs", i));
          break;
        end
      end
    end
    beats.delete();
    beat_lasts.delete();
    sent_beats.delete();
  endtask

  // beats of several packets, with TLAST at the given beats
  task automatic expect_packets(input int ends[$]);
    if (beats.size() != sent_beats.size()) begin
      fail($sformatf("%0d beats forwarded, expected %0d", beats.size(), sent_beats.size()));
    end else begin
      for (int i = 0; i < beats.size(); i++) begin
        if (beats[i] != sent_beats[i] || beat_lasts[i] != (i inside {ends})) begin
          fail($sformatf("forwarded beat %0d differs", i));
          break;
        end
      end
    end
    beats.delete();
    beat_lasts.delete();
    sent_beats.delete();
  endtask

  task automatic expect_no_token(input int cycles);
    wait_cycles(cycles);
    if (tokens.size() != 0) begin
      fail($sformatf("unexpected token for job %0d", tokens[0].desc.job_id));
      tokens.delete();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Completion side
  // ---------------------------------------------------------------------------
  function automatic logic [CPL_W-1:0] ref_record(input job_t job);
    logic [CPL_W-1:0] raw;
    raw          = '0;
    raw[15:0]    = job.desc.job_id;
    raw[31:16]   = {job.status.flags, job.status.code};
    raw[37:32]   = job.iters;
    raw[45:40]   = job.iter_cap;
    raw[53:48]   = job.rows;
    raw[56]      = job.desc.bg;
    raw[79:64]   = job.ring_index;
    raw[96]      = job.desc.tb_mark;
    raw[101:100] = job.desc.tb_context;
    raw[111:104] = job.desc.cb_index;
    raw[119:112] = job.desc.cb_count;
    raw[191:128] = job.t_start;
    raw[255:192] = job.t_finish;
    return raw;
  endfunction

  // The result of a job that has passed the later stages. An INVALID job
  // stays INVALID.
  function automatic job_t done_result(input job_t token);
    job_t job;
    job = token;
    job.status.code  = (token.status.code == ST_INVALID) ? ST_INVALID
        : status_code_e'($urandom_range(5, 0));
    job.status.flags = FLAGS_W'($urandom());
    job.iters = ITER_W'($urandom_range(32, 0));
    job.iter_cap = ITER_W'($urandom_range(32, 0));
    job.rows = ROW_W'($urandom_range(46, 4));
    job.t_start = {$urandom(), $urandom()};
    job.t_finish = {$urandom(), $urandom()};
    return job;
  endfunction

  task automatic offer_done(input job_t job, input trace_t words = '0);
    done_in.valid    <= 1'b1;
    done_in.job      <= job;
    done_trace.words <= words;
    do begin
      @(posedge clk);
    end while (!done_in.ready && rst_n);
    done_in.valid <= 1'b0;
    @(posedge clk);
  endtask

  // completes the oldest job that rate recovery took
  task automatic complete_next(output job_t job);
    int waited;
    waited = 0;
    while (in_pipe.size() == 0 && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (in_pipe.size() == 0) begin
      fail("no job in the pipeline to complete");
      job = '0;
      return;
    end
    job = done_result(in_pipe.pop_front());
    offer_done(job);
  endtask

  // ---------------------------------------------------------------------------
  // Background pipeline and host: completions and record consumption
  // ---------------------------------------------------------------------------
  bit auto_complete;
  bit completing;
  bit auto_consume;
  bit consuming;

  initial begin : pipeline_model
    forever begin
      @(posedge clk);
      if (rst_n && auto_complete && in_pipe.size() != 0 && chance(10)) begin
        job_t job;
        completing = 1'b1;
        complete_next(job);
        completing = 1'b0;
      end
    end
  end

  initial begin : host_consumer
    forever begin
      repeat (40) @(posedge clk);
      if (rst_n && auto_consume) begin
        logic [31:0] tail;
        consuming = 1'b1;
        reg_read(REG_CRING_TAIL, tail);
        reg_write(REG_CRING_HEAD, tail);
        consuming = 1'b0;
      end
    end
  end

  task automatic set_auto(input bit on);
    auto_complete = on;
    auto_consume  = on;
    if (!on) begin
      wait (!completing && !consuming);
    end
  endtask

  task automatic wait_idle(input int limit = 20000);
    logic [31:0] data;
    int          polls;
    polls = 0;
    do begin
      reg_read(REG_STATUS, data);
      polls++;
    end while (!data[STAT_IDLE] && polls < limit);
    if (!data[STAT_IDLE]) fail("block does not become idle");
  endtask

  // ---------------------------------------------------------------------------
  // AXI monitors: descriptor reads against completion responses
  // ---------------------------------------------------------------------------
  int last_cpl_b_cycle;
  int last_desc_ar_cycle;

  // DRING_HEAD takes its new value 10 to 18 cycles after the last beat
  localparam int HEAD_DELAY_MIN = 10;
  localparam int HEAD_DELAY_MAX = 18;
  int                desc_arrivals[$];
  logic [RING_W-1:0] head_before;

  always @(posedge clk) begin
    if (!rst_n || u_dut.dring_clear || u_dut.desc_error) begin
      desc_arrivals.delete();
    end else begin
      if (mem_axi.rvalid && mem_axi.rready && mem_axi.rlast && mem_axi.rid == AXI_ID_DESC) begin
        desc_arrivals.push_back(cycle);
      end
      if (u_dut.dring_head != head_before && desc_arrivals.size() != 0) begin
        int delay;
        delay = cycle - desc_arrivals.pop_front();
        if (delay < HEAD_DELAY_MIN || delay > HEAD_DELAY_MAX) begin
          fail($sformatf("DRING_HEAD advanced %0d cycles after the descriptor's last beat", delay));
        end
      end
    end
    head_before <= u_dut.dring_head;
  end

  always @(posedge clk) begin
    if (mem_axi.bvalid && mem_axi.bready && mem_axi.bid == AXI_ID_CPL) begin
      last_cpl_b_cycle <= cycle;
    end
    if (mem_axi.arvalid && mem_axi.arready && mem_axi.arid == AXI_ID_DESC) begin
      last_desc_ar_cycle <= cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Record writer reference: traces, records and counter events
  // ---------------------------------------------------------------------------
  // A job handed on with the trace bit and a code other than INVALID gets its
  // trace before its record, unless a record response with an error came
  // first. Traces follow job order, and a record counts at its OKAY response
  // while no error has come.
  typedef struct {
    longint unsigned addr;
    trace_t          words;
    int              job_id;
  } trace_due_t;

  typedef struct {
    int cycle;
    int decoded;
    int iters;
    int early;
    int crc_fail;
    int skipped;
    int capped;
  } record_event_t;

  job_t          done_jobs    [int];
  bit            traced_jobs  [int];
  int            handon_cycle [int];
  int            trace_b_cycle[int];
  int            trace_b_resp [int];
  trace_due_t    traces_due   [$];
  trace_due_t    trace_w_q    [$];
  int            trace_b_ids  [$];
  int            record_b_ids [$];
  bit            cpl_kinds    [$];
  int            trace_beat;
  bit            cpl_aw_held;
  bit            tb_halted;
  int            halt_cycle;
  int            trace_writes;
  int            cpl_records;
  record_event_t record_events[$];
  int            busy_before  [int];
  int            busy_total;
  bit            busy_random;

  function automatic bit gets_trace(input job_t job);
    return job.desc.trace && job.status.code != ST_INVALID;
  endfunction

  always @(posedge clk) begin
    if (busy_random) begin
      decode_busy <= chance(50);
    end
  end

  always @(posedge clk) begin
    busy_before[cycle] = busy_total;
    if (decode_busy === 1'b1) begin
      busy_total++;
    end
    if (!rst_n) begin
      traces_due.delete();
      trace_w_q.delete();
      trace_b_ids.delete();
      record_b_ids.delete();
      cpl_kinds.delete();
      trace_beat  = 0;
      cpl_aw_held = 1'b0;
      tb_halted   = 1'b0;
    end else begin
      // writes as the writer presents them
      if (cpl_axi.awvalid && !cpl_aw_held) begin
        if (cpl_axi.awlen == AXI_LEN_TRACE) begin
          trace_due_t due;
          trace_writes++;
          if (tb_halted && halt_cycle < cycle) begin
            fail("trace written after a fatal completion error");
          end
          if (traces_due.size() == 0) begin
            fail($sformatf("trace at %h without a traced job", cpl_axi.awaddr));
            due.addr   = cpl_axi.awaddr;
            due.words  = '0;
            due.job_id = -1;
          end else begin
            due = traces_due.pop_front();
            if (cpl_axi.awaddr != due.addr) begin
              fail($sformatf(
                   "trace of job %0d at %h, expected %h", due.job_id, cpl_axi.awaddr, due.addr));
            end
          end
          trace_w_q.push_back(due);
          trace_b_ids.push_back(due.job_id);
        end else if (cpl_axi.awlen != '0) begin
          fail($sformatf("completion writer burst of %0d beats", int'(cpl_axi.awlen) + 1));
        end
        cpl_kinds.push_back(cpl_axi.awlen == AXI_LEN_TRACE);
      end
      cpl_aw_held = cpl_axi.awvalid && !cpl_axi.awready;

      // data: trace beats hold words 8j to 8j + 7, a traced job's record
      // follows its trace response
      if (cpl_axi.wvalid && cpl_axi.wready) begin
        if (trace_w_q.size() != 0) begin
          if (cpl_axi.wdata != trace_w_q[0].words[8*trace_beat+:8]
              || cpl_axi.wlast != (trace_beat == TRACE_BEATS - 1)) begin
            fail($sformatf("trace beat %0d of job %0d differs", trace_beat, trace_w_q[0].job_id));
          end
          trace_beat++;
          if (cpl_axi.wlast) begin
            void'(trace_w_q.pop_front());
            trace_beat = 0;
          end
        end else begin
          int id;
          id = int'(cpl_axi.wdata[15:0]);
          cpl_records++;
          if (traced_jobs.exists(id) && !trace_b_cycle.exists(id)) begin
            fail($sformatf("record of job %0d before its trace response", id));
          end
          traced_jobs.delete(id);
          record_b_ids.push_back(id);
        end
      end

      // responses in issue order
      if (cpl_axi.bvalid && cpl_axi.bready) begin
        if (cpl_kinds.size() == 0) begin
          fail("completion writer response without a write");
        end else if (cpl_kinds.pop_front()) begin
          int id;
          id = trace_b_ids.pop_front();
          trace_b_cycle[id] = cycle;
          trace_b_resp[id] = int'(cpl_axi.bresp);
        end else begin
          int id;
          id = record_b_ids.pop_front();
          if (!tb_halted && cpl_axi.bresp != AXI_RESP_OKAY) begin
            tb_halted  = 1'b1;
            halt_cycle = cycle;
            traces_due.delete();
          end else if (!tb_halted) begin
            record_event_t event_seen;
            job_t          job;
            job                 = done_jobs[id];
            event_seen.cycle    = cycle;
            event_seen.decoded  = job.status.code == ST_DECODED;
            event_seen.iters    = event_seen.decoded ? int'(job.iters) : 0;
            event_seen.early    = job.status.flags[FL_EARLY_TERM];
            event_seen.crc_fail = job.status.flags[FL_CRC_FAIL];
            event_seen.skipped  = job.status.code == ST_DEADLINE;
            event_seen.capped   = job.status.flags[FL_CAPPED];
            record_events.push_back(event_seen);
          end
        end
      end

      // hand-on
      if (done_in.valid && done_in.ready) begin
        int id;
        id               = int'(done_in.job.desc.job_id);
        done_jobs[id]    = done_in.job;
        handon_cycle[id] = cycle;
        trace_b_cycle.delete(id);
        trace_b_resp.delete(id);
        if (gets_trace(done_in.job) && !tb_halted) begin
          trace_due_t due;
          due.addr    = done_in.job.desc.trace_addr;
          due.words   = done_trace.words;
          due.job_id  = id;
          traced_jobs[id] = 1'b1;
          traces_due.push_back(due);
        end
      end

      if (u_dut.cring_clear) begin
        tb_halted = 1'b0;
      end
    end
  end

  // Counter value expected at a read in access cycle to, after a clear in
  // access cycle from. An event of the clear's cycle counts.
  function automatic logic [31:0] expected_counter(input logic [11:0] addr, input int from,
                                                   input int to);
    int sum;
    sum = 0;
    if (addr == REG_BUSY_CYCLES) begin
      return 32'(busy_before[to] - busy_before[from]);
    end
    foreach (record_events[i]) begin
      if (record_events[i].cycle >= from && record_events[i].cycle < to) begin
        case (addr)
          REG_JOB_COUNT:      sum += 1;
          REG_DECODE_COUNT:   sum += record_events[i].decoded;
          REG_ITER_COUNT:     sum += record_events[i].iters;
          REG_ET_COUNT:       sum += record_events[i].early;
          REG_CRC_FAIL_COUNT: sum += record_events[i].crc_fail;
          REG_SKIP_COUNT:     sum += record_events[i].skipped;
          REG_CAPPED_COUNT:   sum += record_events[i].capped;
          default:            sum += 0;
        endcase
      end
    end
    return 32'(sum);
  endfunction

  // every counter against the events since the clear in access cycle from;
  // no stray packet is sent meanwhile
  task automatic check_counters(input string name, input int from);
    logic [11:0] counters[8] = '{
        REG_JOB_COUNT,
        REG_DECODE_COUNT,
        REG_ITER_COUNT,
        REG_ET_COUNT,
        REG_CRC_FAIL_COUNT,
        REG_SKIP_COUNT,
        REG_CAPPED_COUNT,
        REG_BUSY_CYCLES
    };
    logic [31:0] data;
    reg_expect(REG_STRAY_COUNT, 32'd0);
    foreach (counters[i]) begin
      reg_read(counters[i], data);
      if (data != expected_counter(counters[i], from, apb_cycle)) begin
        fail($sformatf(
             "%s: counter %03h reads %0d, expected %0d",
             name,
             counters[i],
             data,
             expected_counter(
                 counters[i], from, apb_cycle
             )
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference CRC-32, bitwise over bytes
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] ref_crc32(input logic [7:0] bytes[]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) begin
      crc = crc ^ 32'(bytes[i]);
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  // ---------------------------------------------------------------------------
  // Test sections
  // ---------------------------------------------------------------------------
  task automatic test_registers();
    logic [31:0] data;
    $display("registers");
    reg_expect(REG_ID, ID_VALUE);
    reg_expect(REG_CONFIG, (LANES == 384) ? 32'h00F6_0180 : 32'h00C0_8020);
    reg_expect(REG_VERSION, 32'h0000_0101);
    reg_expect(REG_CTRL, 32'h0);
    reg_expect(REG_STATUS, 32'h1, 32'h307);
    reg_expect(REG_INT_STATUS, 32'h0);
    reg_expect(REG_DRING_SIZE, 32'd0);
    reg_expect(REG_CRING_SIZE, 32'd0);

    // unmapped and read-only
    reg_read(12'h01C, data, 1'b1);
    reg_read(12'h0FF, data, 1'b1);
    reg_write(12'h0FC, 32'h1, 1'b1);
    reg_write(REG_ID, 32'h1, 1'b1);
    reg_write(REG_VERSION, 32'h1, 1'b1);
    reg_expect(REG_VERSION, 32'h0000_0101);
    reg_write(REG_STATUS, 32'h1, 1'b1);
    reg_write(REG_DRING_HEAD, 32'h1, 1'b1);
    reg_write(REG_CRING_TAIL, 32'h1, 1'b1);
    reg_write(REG_JOB_COUNT, 32'h1, 1'b1);
    reg_write(REG_TIME_HI, 32'h1, 1'b1);
    reg_write(REG_CONFIG + 12'h2, 32'h1, 1'b1);

    // byte strobes
    reg_write(REG_NODATA_TIMEOUT, 32'hA1B2_C3D4);
    reg_write(REG_NODATA_TIMEOUT, 32'h1122_3344, 1'b0, 4'b0101);
    reg_expect(REG_NODATA_TIMEOUT, 32'hA122_C344);
    reg_write(REG_NODATA_TIMEOUT, 32'h0);
    reg_write(REG_INT_ENABLE, 32'hFFFF_FFFF, 1'b0, 4'b0010);
    reg_expect(REG_INT_ENABLE, 32'h0);
    reg_write(REG_INT_ENABLE, 32'hF);
    reg_expect(REG_INT_ENABLE, 32'hF);

    // aligned bases, address bits 1:0 ignored
    reg_write(REG_DRING_BASE_LO, 32'(DRING_BASE) | 32'h3F);
    reg_expect(REG_DRING_BASE_LO, 32'(DRING_BASE));
    reg_read(REG_DRING_BASE_LO + 12'h1, data);
    if (data != 32'(DRING_BASE)) fail($sformatf("read at 021 returns %08h", data));
    reg_write(REG_DRING_BASE_HI + 12'h3, 32'(DRING_BASE >> 32));
    reg_expect(REG_DRING_BASE_HI, 32'(DRING_BASE >> 32));

    // a size below 2 is accepted and disables the ring, bits 31:16 are ignored
    reg_write(REG_DRING_SIZE, 32'd1);
    reg_expect(REG_DRING_SIZE, 32'd1);
    reg_write(REG_DRING_TAIL, 32'd1, 1'b1);
    reg_write(REG_DRING_TAIL, 32'd0);
    reg_write(REG_DRING_SIZE, 32'h1_0000);
    reg_expect(REG_DRING_SIZE, 32'd0);
    reg_write(REG_DRING_TAIL, 32'd0, 1'b1);
    reg_write(REG_DRING_SIZE, 32'h5_0000 | DRING_SIZE);
    reg_expect(REG_DRING_SIZE, DRING_SIZE);
    reg_write(REG_DRING_TAIL, DRING_SIZE, 1'b1);
    reg_expect(REG_DRING_TAIL, 32'd0);

    // a size write clears the ring's pointers
    reg_write(REG_DRING_TAIL, 32'h0003_0005);
    reg_expect(REG_DRING_TAIL, 32'd5);
    reg_write(REG_DRING_SIZE, DRING_SIZE);
    reg_expect(REG_DRING_TAIL, 32'd0);
    reg_write(REG_CRING_BASE_LO, 32'(CRING_BASE));
    reg_write(REG_CRING_BASE_HI, 32'(CRING_BASE >> 32));
    reg_write(REG_CRING_SIZE, CRING_SIZE);
    reg_write(REG_CRING_HEAD, CRING_SIZE, 1'b1);
    reg_write(REG_CRING_HEAD, 32'd2);
    reg_expect(REG_CRING_HEAD, 32'd2);
    reg_write(REG_CRING_SIZE, CRING_SIZE);
    reg_expect(REG_CRING_HEAD, 32'd0);
    reg_expect(REG_CRING_SIZE, CRING_SIZE);

    // geometry stays writable while enabled and idle
    reg_write(REG_CTRL, 32'h1);
    reg_write(REG_DRING_SIZE, 32'd16);
    reg_expect(REG_DRING_SIZE, 32'd16);
    reg_write(REG_DRING_SIZE, DRING_SIZE);
    reg_write(REG_CRING_BASE_LO, 32'(CRING_BASE));

    // ring reset while idle, written together with enable
    reg_write(REG_CRING_HEAD, 32'd3);
    reg_write(REG_CTRL, 32'h3);
    reg_expect(REG_CTRL, 32'h1);
    reg_expect(REG_CRING_HEAD, 32'd0);
    reg_write(REG_CTRL, 32'h0);

    // pair_disable is plain RW, and a write of enable alone clears it
    if (pair_disable !== 1'b0) fail("pair_disable not 0 after reset");
    reg_write(REG_CTRL, 32'h4);
    reg_expect(REG_CTRL, 32'h4);
    if (pair_disable !== 1'b1) fail("pair_disable output low after CTRL write of 4");
    reg_write(REG_CTRL, 32'hFFFF_FFF8);
    reg_expect(REG_CTRL, 32'h0);
    if (pair_disable !== 1'b0) fail("pair_disable output high after CTRL write of 0");
    reg_write(REG_CTRL, 32'h7);
    reg_expect(REG_CTRL, 32'h5);
    if (pair_disable !== 1'b1) fail("pair_disable output low after CTRL write of 7");
    reg_write(REG_CTRL, 32'h0, 1'b0, 4'b1110);
    reg_expect(REG_CTRL, 32'h5);
    reg_write(REG_CTRL, 32'h1);
    reg_expect(REG_CTRL, 32'h1);
    if (pair_disable !== 1'b0) fail("pair_disable kept by a CTRL write of enable alone");
    reg_write(REG_CTRL, 32'h0);

    // time, high word latched by the low read
    reg_read(REG_TIME_LO, data);
    begin
      logic [31:0] hi;
      logic [63:0] sample;
      sample = time_now;
      wait_cycles(3);
      reg_read(REG_TIME_HI, hi);
      if (hi != sample[63:32]) begin
        fail($sformatf("TIME_HI %08h, expected %08h", hi, sample[63:32]));
      end
    end
  endtask

  task automatic test_descriptors();
    fields_t f;
    int      first;
    $display("descriptor fetch, checks and matching");
    set_auto(1'b1);
    reg_write(REG_CTRL, 32'h1);
    for (int round = 0; round < 10; round++) begin
      int count;
      count = $urandom_range(4, 1);
      first = posted.size();
      for (int i = 0; i < count; i++) begin
        f = random_fields(100 + first + i);
        if (chance(30)) begin
          f = random_tb(f);
          if (f.tb_mark != 0 && chance(30)) f = disturb_tb(f);
        end
        if (chance(35)) begin
          f = break_field(f, $urandom_range(RULES - 1, 0));
        end
        post_descriptor(f, i == count - 1);
      end
      for (int i = 0; i < count; i++) begin
        f = posted[first+i];
        send_packet(f.job_id, ref_valid(f) ? packet_beats(f) : $urandom_range(3, 1), ref_valid(f));
        expect_token(f, (first + i) % DRING_SIZE, ref_valid(f) ? ST_DECODED : ST_INVALID);
        expect_beats();
      end
    end
    wait_head(dring_tail);

    // every rule once
    for (int rule = 0; rule < RULES; rule++) begin
      f = break_field(random_fields(300 + rule), rule);
      if (ref_valid(f)) begin
        fail($sformatf("rule %0d breaks nothing", rule));
      end
      post_descriptor(f);
      send_packet(f.job_id, 2, 1'b0);
      expect_token(f, (posted.size() - 1) % DRING_SIZE, ST_INVALID);
    end
    if (beats.size() != 0) begin
      fail("beats of invalid jobs were forwarded");
      beats.delete();
      beat_lasts.delete();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Transport-block marking
  // ---------------------------------------------------------------------------
  // Geometry with a chosen K' and every base rule met
  function automatic fields_t with_kprime(input fields_t f, input int bg, input int zc,
                                          input int kprime);
    f.bg     = bg;
    f.zc     = zc;
    f.ncb    = ((bg == 0) ? 66 : 50) * zc;
    f.filler = ((bg == 0) ? 22 : 10) * zc - kprime;
    return f;
  endfunction

  function automatic fields_t marked(input fields_t f, input int crc_type, input int count,
                                     input int index);
    f.crc_type     = crc_type;
    f.tb_mark      = 1;
    f.tb_context   = $urandom_range(3, 0);
    f.cb_count     = count;
    f.cb_index     = index;
    f.dw5_reserved = chance(50) ? $urandom() : 0;
    return f;
  endfunction

  // One descriptor through the checks; intended is what the case was built
  // for, and the expected outcome comes from the reference rules
  task automatic tb_case(input string name, input fields_t f, input bit intended);
    bit valid;
    valid = ref_valid(f);
    if (!ref_base_valid(f) || valid != intended) begin
      fail($sformatf(
           "test setup: %s breaks a base rule or is %0s", name, valid ? "valid" : "invalid"));
    end
    post_descriptor(f);
    if (valid) begin
      send_packet(f.job_id, packet_beats(f));
      expect_token(f, (posted.size() - 1) % DRING_SIZE, ST_DECODED);
      expect_beats();
    end else begin
      send_packet(f.job_id, 2, 1'b0);
      expect_token(f, (posted.size() - 1) % DRING_SIZE, ST_INVALID);
    end
  endtask

  task automatic test_tb_rules();
    localparam int NONE = 0;
    localparam int CRC24A = 1;
    localparam int CRC24B = 2;
    localparam int CRC16 = 3;
    fields_t f;
    int      id;
    $display("transport-block marking rules");
    id = 1500;

    // r and C
    f  = with_kprime(random_fields(id++), 0, 8, 128);
    tb_case("r = C", marked(f, CRC24B, 3, 3), 1'b0);
    tb_case("r = C + 1", marked(f, CRC24B, 3, 4), 1'b0);
    tb_case("r = 255, C = 3", marked(f, CRC24B, 3, 255), 1'b0);
    tb_case("r = 255, C = 254", marked(f, CRC24B, 254, 255), 1'b0);
    tb_case("C = 0, r = 0", marked(f, CRC24A, 0, 0), 1'b0);
    tb_case("C = 0, r = 7", marked(f, CRC16, 0, 7), 1'b0);
    tb_case("r = C - 1", marked(f, CRC24B, 3, 2), 1'b1);
    tb_case("r = 0, C = 2", marked(f, CRC24B, 2, 0), 1'b1);
    tb_case("r = 0, C = 1", marked(f, CRC24A, 1, 0), 1'b1);

    // crc_type against C
    tb_case("C = 2 with CRC24A", marked(f, CRC24A, 2, 0), 1'b0);
    tb_case("C = 2 with CRC16", marked(f, CRC16, 2, 1), 1'b0);
    tb_case("C = 2 with no CRC", marked(f, NONE, 2, 1), 1'b0);
    tb_case("C = 200 with CRC24A", marked(f, CRC24A, 200, 100), 1'b0);
    tb_case("C = 1 with CRC24B", marked(f, CRC24B, 1, 0), 1'b0);
    tb_case("C = 1 with no CRC", marked(f, NONE, 1, 0), 1'b0);
    tb_case("C = 1 with CRC16", marked(f, CRC16, 1, 0), 1'b1);

    // K' - L a whole number of bytes
    for (int offset = 1; offset < 8; offset++) begin
      f = with_kprime(random_fields(id++), 0, 8, 128 - offset);
      tb_case($sformatf("C = 3, K' = %0d", 128 - offset), marked(f, CRC24B, 3, 1), 1'b0);
      tb_case($sformatf("C = 1, CRC24A, K' = %0d", 128 - offset), marked(f, CRC24A, 1, 0), 1'b0);
    end
    f = with_kprime(random_fields(id++), 1, 3, 25);
    tb_case("C = 1, CRC16, K' = 25", marked(f, CRC16, 1, 0), 1'b0);
    f = with_kprime(random_fields(id++), 1, 6, 60);
    tb_case("C = 2, K' = 60", marked(f, CRC24B, 2, 1), 1'b0);
    f = with_kprime(random_fields(id++), 0, 32, 701);
    tb_case("C = 5, K' = 701", marked(f, CRC24B, 5, 4), 1'b0);

    // K' - L - L_TB below 8, down to the smallest K' of whole bytes
    f = with_kprime(random_fields(id++), 1, 2, 8);
    tb_case("C = 1, CRC16, K' = 8", marked(f, CRC16, 1, 0), 1'b0);
    f = with_kprime(random_fields(id++), 1, 2, 16);
    tb_case("C = 1, CRC16, K' = 16", marked(f, CRC16, 1, 0), 1'b0);
    tb_case("C = 1, CRC24A, K' = 16", marked(f, CRC24A, 1, 0), 1'b0);
    tb_case("C = 2, K' = 16", marked(f, CRC24B, 2, 0), 1'b0);
    f = with_kprime(random_fields(id++), 1, 4, 24);
    tb_case("C = 1, CRC24A, K' = 24", marked(f, CRC24A, 1, 0), 1'b0);
    tb_case("C = 2, K' = 24", marked(f, CRC24B, 2, 1), 1'b0);
    f = with_kprime(random_fields(id++), 1, 6, 48);
    tb_case("C = 2, K' = 48", marked(f, CRC24B, 2, 0), 1'b0);

    // K' - L - L_TB = 8
    f = with_kprime(random_fields(id++), 1, 3, 24);
    tb_case("C = 1, CRC16, K' = 24", marked(f, CRC16, 1, 0), 1'b1);
    f = with_kprime(random_fields(id++), 1, 4, 32);
    tb_case("C = 1, CRC24A, K' = 32", marked(f, CRC24A, 1, 0), 1'b1);
    f = with_kprime(random_fields(id++), 1, 6, 56);
    tb_case("C = 2, r = 1, K' = 56", marked(f, CRC24B, 2, 1), 1'b1);
    f = with_kprime(random_fields(id++), 0, 4, 56);
    tb_case("C = 255, r = 0, K' = 56", marked(f, CRC24B, 255, 0), 1'b1);

    // the largest K' and C
    f = with_kprime(random_fields(id++), 0, 32, 704);
    tb_case("C = 255, r = 254, K' = 704", marked(f, CRC24B, 255, 254), 1'b1);
    tb_case("C = 1, CRC16, K' = 704", marked(f, CRC16, 1, 0), 1'b1);

    // reserved dw5 bits are ignored on a marked job
    f = marked(with_kprime(random_fields(id++), 0, 8, 128), CRC24B, 3, 2);
    f.dw5_reserved = DW5_RESERVED;
    tb_case("marked, reserved bits set", f, 1'b1);

    // unmarked jobs ignore every other dw5 bit
    f              = with_kprime(random_fields(id++), 1, 2, 5);
    f.dw5_reserved = 32'hFFFF_FFFE;
    f.tb_context   = 3;
    f.cb_index     = 255;
    f.cb_count     = 255;
    tb_case("unmarked, dw5 all ones but tb_mark", f, 1'b1);
    f = with_kprime(random_fields(id++), 1, 2, 8);
    f.crc_type = NONE;
    f.cb_count = 0;
    f.cb_index = 9;
    tb_case("unmarked, C = 0, r = 9, K' = 8", f, 1'b1);
    f = with_kprime(random_fields(id++), 0, 8, 129);
    f.crc_type = CRC24A;
    f.cb_count = 3;
    f.cb_index = 3;
    tb_case("unmarked, C = 3, r = 3, CRC24A, K' = 129", f, 1'b1);
    for (int i = 0; i < 6; i++) begin
      tb_case("unmarked, random dw5", garble_dw5(random_fields(id++)), 1'b1);
    end

    // marked jobs on random geometry, some disturbed
    for (int i = 0; i < 24; i++) begin
      f = random_tb(random_fields(id++));
      if (f.tb_mark == 0) f = marked(with_kprime(f, 0, 8, 128), CRC24B, 3, 0);
      if (i % 2 == 1) f = disturb_tb(f);
      if (ref_base_valid(f)) tb_case($sformatf("random %0d", i), f, ref_valid(f));
    end
    wait_head(dring_tail);
  endtask

  // ---------------------------------------------------------------------------
  // Soft-buffer format and level table
  // ---------------------------------------------------------------------------
  task automatic test_sb_levels();
    fields_t f;
    fields_t base;
    int      id;
    $display("soft-buffer format and level table");
    id = 1700;

    // tables at their edges
    tb_case("levels 1 to 7", even_table(random_fields(id++), 1, 1), 1'b1);
    tb_case("levels 25 to 31", even_table(random_fields(id++), 25, 1), 1'b1);
    tb_case("levels 1 to 31 by 5", even_table(random_fields(id++), 1, 5), 1'b1);
    f = random_table(random_fields(id++));
    f.level[7] = LEVEL_MAX;
    tb_case("random table with L7 = 31", f, 1'b1);
    f = even_table(random_fields(id++), 2, 1);
    f.level[7] = LEVEL_MAX;
    tb_case("levels 2 to 7 and 31", f, 1'b1);

    // L1 = 0 alone
    tb_case("levels 0 to 6", even_table(random_fields(id++), 0, 1), 1'b0);
    tb_case("L1 = 0 on 0, 6, 11, ..., 31", break_table(
            even_table(random_fields(id++), 1, 5), BREAK_ZERO, 1), 1'b0);
    tb_case("L1 = 0 on a random table", break_table(random_table(random_fields(id++)), BREAK_ZERO, 1
            ), 1'b0);

    // each pair equal alone, then each pair falling alone
    for (int pair = 1; pair <= 6; pair++) begin
      base = random_table(random_fields(id++));
      tb_case($sformatf("L%0d = L%0d", pair, pair + 1), break_table(base, BREAK_EQUAL, pair), 1'b0);
      base = random_table(random_fields(id++));
      tb_case($sformatf("L%0d > L%0d", pair, pair + 1), break_table(base, BREAK_SWAP, pair), 1'b0);
    end
    for (int pair = 1; pair <= 6; pair++) begin
      tb_case($sformatf("packed low, L%0d = L%0d", pair, pair + 1), break_table(
              even_table(random_fields(id++), 1, 1), BREAK_EQUAL, pair), 1'b0);
      tb_case($sformatf("packed high, L%0d > L%0d", pair, pair + 1), break_table(
              even_table(random_fields(id++), 25, 1), BREAK_SWAP, pair), 1'b0);
    end
    f = even_table(random_fields(id++), 1, 1);
    f.level[7] = 0;
    tb_case("L7 = 0 after a rising table", f, 1'b0);
    f = even_table(random_fields(id++), 25, 1);
    f.level[1] = LEVEL_MAX;
    tb_case("L1 = 31, then 26 to 31", f, 1'b0);

    // reserved bits of dw10 and dw11 on a 4-bit table, valid and broken
    f               = random_table(random_fields(id++));
    f.dw10_reserved = '1;
    f.dw11_reserved = '1;
    tb_case("4-bit, reserved bits set", f, 1'b1);
    f               = break_table(even_table(random_fields(id++), 25, 1), BREAK_EQUAL, 6);
    f.dw10_reserved = '1;
    f.dw11_reserved = '1;
    tb_case("4-bit, reserved bits set, L6 = L7", f, 1'b0);

    // byte format ignores every level bit
    f = even_table(random_fields(id++), 0, 1);
    f.sb_format = 0;
    tb_case("byte format, levels 0 to 6", f, 1'b1);
    f = break_table(even_table(random_fields(id++), 25, 1), BREAK_SWAP, 3);
    f.sb_format = 0;
    tb_case("byte format, L3 > L4", f, 1'b1);
    f = random_fields(id++);
    f.sb_format = 0;
    foreach (f.level[i]) f.level[i] = LEVEL_MAX;
    f.dw10_reserved = '1;
    f.dw11_reserved = '1;
    tb_case("byte format, dw10 and dw11 all ones but sb_format", f, 1'b1);
    f = even_table(random_fields(id++), 31, -5);
    f.sb_format = 0;
    tb_case("byte format, levels falling from 31", f, 1'b1);
    for (int i = 0; i < 6; i++) begin
      f = byte_levels(random_fields(id++));
      f.dw10_reserved = $urandom();
      f.dw11_reserved = $urandom();
      tb_case("byte format, random level bits", f, 1'b1);
    end

    // random tables, half of them broken, on random descriptors
    for (int i = 0; i < 24; i++) begin
      f = random_table(random_fields(id++));
      if (i % 2 == 1) f = random_break_table(f);
      if (chance(30)) f = random_tb(f);
      tb_case($sformatf("random table %0d", i), f, ref_levels_valid(f));
    end
    wait_head(dring_tail);
  endtask

  task automatic test_idle_rules();
    fields_t f;
    $display("idle rules");
    wait_idle();
    set_auto(1'b0);

    // a job awaiting data keeps the block busy
    f = random_fields(450);
    post_descriptor(f);
    wait_head(dring_tail);
    reg_expect(REG_STATUS, 32'h0, 32'h1);
    reg_write(REG_DRING_SIZE, 32'd16, 1'b1);
    reg_write(REG_CRING_BASE_HI, 32'h0, 1'b1);
    reg_expect(REG_DRING_SIZE, DRING_SIZE);
    reg_expect(REG_CRING_BASE_HI, 32'(CRING_BASE >> 32));

    // a ring reset outside idle is dropped, the enable bit is written
    reg_write(REG_CTRL, 32'h2);
    reg_expect(REG_CTRL, 32'h0);
    reg_expect(REG_DRING_TAIL, dring_tail);
    reg_expect(REG_DRING_HEAD, dring_tail);
    reg_write(REG_CTRL, 32'h3);
    reg_expect(REG_CTRL, 32'h1);
    reg_expect(REG_DRING_HEAD, dring_tail);

    // the job holds its queue entry up to its record's response
    send_packet(f.job_id, packet_beats(f));
    expect_token(f, (posted.size() - 1) % DRING_SIZE, ST_DECODED);
    expect_beats();
    wait_cycles(20);
    reg_expect(REG_STATUS, 32'h0, 32'h1);
    set_auto(1'b1);
    wait_idle();
  endtask

  task automatic test_matching();
    fields_t        a;
    fields_t        b;
    logic    [31:0] data;
    int             base;
    int             held;
    $display("packet matching");

    // packet for a later job ends the head with no data
    base = posted.size();
    a = random_fields(500);
    b = random_fields(501);
    post_descriptor(a, 1'b0);
    post_descriptor(b);
    wait_head(dring_tail);
    send_packet(b.job_id, packet_beats(b));
    expect_token(a, base % DRING_SIZE, ST_NO_DATA);
    expect_token(b, (base + 1) % DRING_SIZE, ST_DECODED);
    expect_beats();

    // stray packet drained when every posted descriptor is fetched
    base = posted.size();
    a = random_fields(502);
    post_descriptor(a);
    wait_head(dring_tail);
    reg_write(REG_INT_STATUS, 32'hF);
    reg_read(REG_STRAY_COUNT, data);
    send_packet(999, 5, 1'b0);
    reg_expect(REG_STRAY_COUNT, data + 1);
    reg_expect(REG_INT_STATUS, 32'h8, 32'h8);
    if (!irq) fail("stray interrupt not raised");
    reg_write(REG_INT_STATUS, 32'h8);
    reg_expect(REG_INT_STATUS, 32'h0, 32'h8);
    send_beat_between_edges(998);
    reg_expect(REG_STRAY_COUNT, data + 2);
    expect_no_token(20);
    send_packet(a.job_id, packet_beats(a));
    expect_token(a, base % DRING_SIZE, ST_DECODED);
    expect_beats();

    // stray packet held while a posted descriptor is unfetched
    base = posted.size();
    a = random_fields(503);
    b = random_fields(504);
    post_descriptor(a);
    wait_head(dring_tail);
    reg_write(REG_CTRL, 32'h0);
    post_descriptor(b);
    fork
      send_packet(b.job_id, packet_beats(b));
      begin
        held = 0;
        repeat (100) begin
          @(posedge clk);
          if (s_llr_tvalid && s_llr_tready) held = -1000;
          held++;
        end
        if (held < 0 || tokens.size() != 0) fail("stray packet not held");
        reg_write(REG_CTRL, 32'h1);
      end
    join
    expect_token(a, base % DRING_SIZE, ST_NO_DATA);
    expect_token(b, (base + 1) % DRING_SIZE, ST_DECODED);
    expect_beats();

    // packet held while no job awaits data, then taken by its descriptor
    base = posted.size();
    a = random_fields(506);
    reg_read(REG_STRAY_COUNT, data);
    fork
      send_packet(a.job_id, packet_beats(a));
      begin
        held = 0;
        repeat (100) begin
          @(posedge clk);
          if (s_llr_tvalid && s_llr_tready) held = -1000;
          held++;
        end
        if (held < 0 || tokens.size() != 0) fail("packet with no job queued not held");
        post_descriptor(a);
      end
    join
    expect_token(a, base % DRING_SIZE, ST_DECODED);
    expect_beats();
    reg_expect(REG_STRAY_COUNT, data);

    // no-data timeout, counted only while a store is free
    base = posted.size();
    a = random_fields(505);
    reg_write(REG_NODATA_TIMEOUT, 32'd60);
    rr_take_jobs = 1'b0;
    post_descriptor(a);
    wait_head(dring_tail);
    expect_no_token(200);
    begin
      int from;
      from = cycle;
      rr_take_jobs = 1'b1;
      expect_token(a, base % DRING_SIZE, ST_NO_DATA);
      if (cycle - from < 60 || cycle - from > 70) begin
        fail($sformatf("no-data timeout after %0d cycles, expected 60", cycle - from));
      end
    end
    reg_write(REG_NODATA_TIMEOUT, 32'd0);

    // a matching packet waits for rate recovery
    base = posted.size();
    a = random_fields(506);
    rr_take_jobs = 1'b0;
    post_descriptor(a);
    wait_head(dring_tail);
    fork
      send_packet(a.job_id, packet_beats(a));
      begin
        wait_cycles(80);
        if (tokens.size() != 0 || beats.size() != 0) fail("packet accepted without a free store");
        rr_take_jobs = 1'b1;
      end
    join
    expect_token(a, base % DRING_SIZE, ST_DECODED);
    expect_beats();
    wait_idle();
    reg_expect(REG_STATUS, 32'h1, 32'h3);
  endtask

  // Eight jobs await data and hold the queue, and the packet for the ninth,
  // unfetched descriptor is held. The no-data timeout ends the eight one after
  // the other, and the ninth is fetched after the first record's response.
  task automatic test_timer_full_queue();
    localparam int TIMEOUT = 50;
    localparam int LAST = QUEUE_DEPTH;
    fields_t f        [QUEUE_DEPTH + 1];
    int      base;
    int      previous;
    job_t    job;
    $display("no-data timeout with a held packet and a full queue");
    wait_idle();
    set_auto(1'b0);
    base = posted.size();
    for (int i = 0; i <= LAST; i++) begin
      f[i] = random_fields(550 + i);
      if (i == 1 || i == LAST - 2) f[i] = break_field(f[i], $urandom_range(RULES - 1, 0));
      post_descriptor(f[i], i == LAST);
    end
    wait_head((base + LAST) % DRING_SIZE);
    wait_cycles(100);
    reg_expect(REG_DRING_HEAD, (base + LAST) % DRING_SIZE);
    if (u_dut.u_desc_reader.entries != QUEUE_DEPTH) begin
      fail($sformatf(
           "%0d queue entries held, expected %0d", u_dut.u_desc_reader.entries, QUEUE_DEPTH));
    end

    fork
      send_packet(f[LAST].job_id, 1);
      begin
        wait_cycles(30);
        if (tokens.size() != 0) fail("token before the timeout");
        reg_write(REG_NODATA_TIMEOUT, TIMEOUT);
        previous = cycle;
        for (int i = 0; i < LAST; i++) begin
          expect_token(f[i], (base + i) % DRING_SIZE, ref_valid(f[i]) ? ST_NO_DATA : ST_INVALID);
          if (i == 0 && last_token_cycle - previous > TIMEOUT + 4) begin
            fail($sformatf("first timeout %0d cycles after the write", last_token_cycle - previous
                 ));
          end
          if (i > 0 && last_token_cycle - previous != TIMEOUT) begin
            fail($sformatf(
                 "job %0d ended %0d cycles after the one before, expected %0d",
                 i,
                 last_token_cycle - previous,
                 TIMEOUT
                 ));
          end
          previous = last_token_cycle;
        end
        expect_no_token(3 * TIMEOUT);
        if (beats.size() != 0 || sent_beats.size() != 0) fail("held packet accepted");
        reg_expect(REG_DRING_HEAD, (base + LAST) % DRING_SIZE);
        reg_write(REG_NODATA_TIMEOUT, 32'd0);

        // one record frees an entry for the ninth descriptor
        complete_next(job);
        expect_token(f[LAST], (base + LAST) % DRING_SIZE, ST_DECODED);
        if (last_desc_ar_cycle <= last_cpl_b_cycle) begin
          fail("ninth descriptor read before the first record's response");
        end
      end
    join
    expect_beats();
    set_auto(1'b1);
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Stored jobs
  // ---------------------------------------------------------------------------
  // A valid stored job with e, qm, rv and llr_scale drawn from every value,
  // in range or not
  function automatic fields_t stored_fields(input int job_id);
    /* verilator no_inline_task */
    fields_t f;
    f           = random_fields(job_id);
    f.stored    = 1;
    f.new_data  = 0;
    f.e         = chance(50) ? $urandom_range(32'hFFFF, 0) : f.e;
    f.qm        = chance(50) ? $urandom_range(15, 0) : f.qm;
    f.rv        = $urandom_range(3, 0);
    f.llr_scale = $urandom_range(255, 0);
    return f;
  endfunction

  // One stored job through the checks. It takes no packet, so its token comes
  // with none sent.
  task automatic stored_case(input string name, input fields_t f, input bit intended);
    if (ref_valid(f) != intended) begin
      fail($sformatf("test setup: %s is %0s", name, intended ? "invalid" : "valid"));
    end
    post_descriptor(f);
    expect_token(f, (posted.size() - 1) % DRING_SIZE, intended ? ST_DECODED : ST_INVALID);
    if (beats.size() != 0) fail($sformatf("%s: beats forwarded", name));
  endtask

  task automatic test_stored_checks();
    fields_t f;
    $display("stored job checks");
    wait_idle();

    // new_data 1 is invalid, with every other field valid
    f          = stored_fields(600);
    f.new_data = 1;
    stored_case("stored with new_data", f, 1'b0);

    // e, qm, rv and llr_scale out of range or unusual
    f   = stored_fields(601);
    f.e = 0;
    stored_case("stored with e 0", f, 1'b1);
    f   = stored_fields(602);
    f.e = E_MAX + 1;
    stored_case("stored with e past E_MAX", f, 1'b1);
    f    = stored_fields(603);
    f.qm = 6;
    f.e  = 6 * 10 + 2;
    stored_case("stored with e not a multiple of qm", f, 1'b1);
    f    = stored_fields(604);
    f.qm = 3;
    stored_case("stored with qm 3", f, 1'b1);
    f    = stored_fields(605);
    f.qm = 0;
    f.e  = 32'hFFFF;
    stored_case("stored with qm 0 and e 65535", f, 1'b1);
    for (int rv = 0; rv < 4; rv++) begin
      f           = stored_fields(606 + rv);
      f.rv        = rv;
      f.llr_scale = (rv == 0) ? 0 : 255 - rv;
      stored_case("stored with rv and llr_scale", f, 1'b1);
    end

    // new_data 1 with e and qm also out of range
    f          = stored_fields(610);
    f.new_data = 1;
    f.qm       = 5;
    f.e        = 0;
    stored_case("stored with new_data, qm 5 and e 0", f, 1'b0);

    // every rule outside qm and e still applies
    for (int rule = 0; rule < RULES; rule++) begin
      if (rule inside {2, 3, 4, 5, RULES - 1}) continue;
      f = break_field(stored_fields(620 + rule), rule);
      stored_case($sformatf("stored job breaking rule %0d", rule), f, 1'b0);
    end

    // marked stored jobs follow the TB rules
    f = stored_fields(640);
    f = random_tb(f);
    if (f.tb_mark != 0) begin
      stored_case("marked stored job", f, 1'b1);
      f.cb_index = f.cb_count;
      f.job_id   = 641;
      stored_case("marked stored job with r = C", f, 1'b0);
    end
    wait_idle();
  endtask

  // Packets against queues that hold stored jobs
  task automatic test_stored_matching();
    fields_t        a;
    fields_t        b;
    fields_t        stored;
    fields_t        x;
    logic    [31:0] data;
    int             base;
    int             from;
    int             alone;
    int             behind;
    $display("packet matching with stored jobs");
    wait_idle();

    // a stored job between the head and the job whose packet arrives
    base   = posted.size();
    a      = random_fields(700);
    stored = stored_fields(701);
    b      = random_fields(702);
    post_descriptor(a, 1'b0);
    post_descriptor(stored, 1'b0);
    post_descriptor(b);
    wait_head(dring_tail);
    expect_no_token(50);
    send_packet(b.job_id, packet_beats(b));
    expect_token(a, base % DRING_SIZE, ST_NO_DATA);
    expect_token(stored, (base + 1) % DRING_SIZE, ST_DECODED);
    expect_token(b, (base + 2) % DRING_SIZE, ST_DECODED);
    expect_beats();

    // the same with an invalid stored job between
    base            = posted.size();
    a               = random_fields(703);
    stored          = stored_fields(704);
    stored.new_data = 1;
    b               = random_fields(705);
    post_descriptor(a, 1'b0);
    post_descriptor(stored, 1'b0);
    post_descriptor(b);
    wait_head(dring_tail);
    send_packet(b.job_id, packet_beats(b));
    expect_token(a, base % DRING_SIZE, ST_NO_DATA);
    expect_token(stored, (base + 1) % DRING_SIZE, ST_INVALID);
    expect_token(b, (base + 2) % DRING_SIZE, ST_DECODED);
    expect_beats();

    // A stored job at the head neither clears nor holds the count of the
    // stream job behind it, which ends exactly when it would alone.
    reg_write(REG_NODATA_TIMEOUT, 32'd60);
    base = posted.size();
    x    = random_fields(710);
    rr_take_jobs = 1'b0;
    post_descriptor(x);
    wait_head(dring_tail);
    from = cycle;
    rr_take_jobs = 1'b1;
    expect_token(x, base % DRING_SIZE, ST_NO_DATA);
    alone        = last_token_cycle - from;

    base         = posted.size();
    stored       = stored_fields(711);
    x            = random_fields(712);
    rr_take_jobs = 1'b0;
    post_descriptor(stored, 1'b0);
    post_descriptor(x);
    wait_head(dring_tail);
    from = cycle;
    rr_take_jobs = 1'b1;
    expect_token(stored, base % DRING_SIZE, ST_DECODED);
    expect_token(x, (base + 1) % DRING_SIZE, ST_NO_DATA);
    behind = last_token_cycle - from;
    if (behind != alone) begin
      fail($sformatf("timeout behind a stored job after %0d cycles, %0d without it", behind, alone
           ));
    end

    // a stored job behind the ingest head waits for the head's timeout
    base   = posted.size();
    x      = random_fields(713);
    stored = stored_fields(714);
    post_descriptor(x, 1'b0);
    post_descriptor(stored);
    wait_head(dring_tail);
    expect_token(x, base % DRING_SIZE, ST_NO_DATA);
    expect_token(stored, (base + 1) % DRING_SIZE, ST_DECODED);
    if (u_dut.u_matcher.timer != '0) fail("count runs with only a stored job queued");
    reg_write(REG_NODATA_TIMEOUT, 32'd0);

    // A packet with a stored job's ID, sent while the stored job is still
    // queued and no store is free, matches no job that awaits data. It is
    // drained as a stray at once, and the stored job is handed on once a
    // store is free. The stream job goes on awaiting its own packet.
    base         = posted.size();
    stored       = stored_fields(720);
    x            = random_fields(721);
    rr_take_jobs = 1'b0;
    post_descriptor(stored, 1'b0);
    post_descriptor(x);
    wait_head(dring_tail);
    reg_read(REG_STRAY_COUNT, data);
    send_packet(stored.job_id, 3, 1'b0);
    reg_expect(REG_STRAY_COUNT, data + 1);
    if (tokens.size() != 0) fail("stored job handed on while no store is free");
    rr_take_jobs = 1'b1;
    expect_token(stored, base % DRING_SIZE, ST_DECODED);
    reg_write(REG_INT_STATUS, 32'h8);
    expect_no_token(50);
    send_packet(x.job_id, packet_beats(x));
    expect_token(x, (base + 1) % DRING_SIZE, ST_DECODED);
    expect_beats();

    // a stored job's ID behind a stream head matches nothing, so the packet
    // is a stray and the head goes on awaiting its own
    base   = posted.size();
    a      = random_fields(727);
    stored = stored_fields(728);
    post_descriptor(a, 1'b0);
    post_descriptor(stored);
    wait_head(dring_tail);
    reg_read(REG_STRAY_COUNT, data);
    send_packet(stored.job_id, 2, 1'b0);
    reg_expect(REG_STRAY_COUNT, data + 1);
    reg_write(REG_INT_STATUS, 32'h8);
    expect_no_token(50);
    send_packet(a.job_id, packet_beats(a));
    expect_token(a, base % DRING_SIZE, ST_DECODED);
    expect_token(stored, (base + 1) % DRING_SIZE, ST_DECODED);
    expect_beats();

    // a stream job with a stored job's ID takes the packet
    base   = posted.size();
    stored = stored_fields(722);
    x      = random_fields(722);
    post_descriptor(stored, 1'b0);
    post_descriptor(x);
    wait_head(dring_tail);
    reg_read(REG_STRAY_COUNT, data);
    send_packet(x.job_id, packet_beats(x));
    expect_token(stored, base % DRING_SIZE, ST_DECODED);
    expect_token(x, (base + 1) % DRING_SIZE, ST_DECODED);
    expect_beats();

    // and a later one ends the head with no data, the stored job between
    // passed over
    base   = posted.size();
    a      = random_fields(723);
    stored = stored_fields(724);
    x      = random_fields(724);
    post_descriptor(a, 1'b0);
    post_descriptor(stored, 1'b0);
    post_descriptor(x);
    wait_head(dring_tail);
    send_packet(x.job_id, packet_beats(x));
    expect_token(a, base % DRING_SIZE, ST_NO_DATA);
    expect_token(stored, (base + 1) % DRING_SIZE, ST_DECODED);
    expect_token(x, (base + 2) % DRING_SIZE, ST_DECODED);
    expect_beats();
    reg_expect(REG_STRAY_COUNT, data);

    // A packet for the ingest head behind a queued stored job waits until
    // the stored job is handed on.
    base         = posted.size();
    stored       = stored_fields(725);
    x            = random_fields(726);
    rr_take_jobs = 1'b0;
    post_descriptor(stored, 1'b0);
    post_descriptor(x);
    wait_head(dring_tail);
    fork
      send_packet(x.job_id, packet_beats(x));
      begin
        wait_cycles(40);
        if (tokens.size() != 0 || beats.size() != 0) fail("packet taken ahead of a stored job");
        rr_take_jobs = 1'b1;
      end
    join
    expect_token(stored, base % DRING_SIZE, ST_DECODED);
    expect_token(x, (base + 1) % DRING_SIZE, ST_DECODED);
    expect_beats();

    // With only stored jobs queued no job awaits data, so a packet with
    // their ID is held, also once they are gone, until a stream job comes.
    base = posted.size();
    a    = stored_fields(730);
    b    = stored_fields(730);
    x    = random_fields(730);
    reg_write(REG_NODATA_TIMEOUT, 32'd20);
    reg_read(REG_STRAY_COUNT, data);
    rr_take_jobs = 1'b0;
    post_descriptor(a, 1'b0);
    post_descriptor(b);
    wait_head(dring_tail);
    fork
      send_packet(x.job_id, packet_beats(x));
      begin
        wait_cycles(60);
        if (tokens.size() != 0 || s_llr_tready) fail("packet taken with only stored jobs queued");
        rr_take_jobs = 1'b1;
        expect_token(a, base % DRING_SIZE, ST_DECODED);
        expect_token(b, (base + 1) % DRING_SIZE, ST_DECODED);
        wait_cycles(100);
        if (tokens.size() != 0 || beats.size() != 0) fail("packet taken with no job queued");
        post_descriptor(x);
      end
    join
    expect_token(x, (base + 2) % DRING_SIZE, ST_DECODED);
    expect_beats();
    reg_expect(REG_STRAY_COUNT, data);
    reg_write(REG_NODATA_TIMEOUT, 32'd0);
    wait_idle();
  endtask

  // Mixed batches of stored and stream jobs, valid or not, with packets for
  // some stream jobs, stray packets and rate recovery stalls. Tokens leave in
  // ring order and beats follow the jobs that took packets.
  task automatic test_stored_order();
    fields_t      batch      [$];
    status_code_e expected   [$];
    int           packet_ends[$];
    bit           stalling;
    $display("hand-off order of stored and stream jobs");
    wait_idle();
    for (int round = 0; round < 30; round++) begin
      int base;
      int count;
      int last_sent;
      base  = posted.size();
      count = $urandom_range(7, 1);
      batch.delete();
      expected.delete();
      packet_ends.delete();
      for (int i = 0; i < count; i++) begin
        fields_t f;
        int      id;
        id = 800 + (chance(20) ? $urandom_range(3, 0) : 10 * round + i);
        if (chance(45)) begin
          f = stored_fields(id);
          if (chance(20)) f.new_data = 1;
          if (chance(15)) f = break_field(f, $urandom_range(13, 6));
        end else begin
          f = random_fields(id);
          if (chance(20)) f = break_field(f, $urandom_range(RULES - 1, 0));
        end
        batch.push_back(f);
        post_descriptor(f, i == count - 1);
      end
      wait_head(dring_tail);

      // the stream job that takes each packet, as the matching rows give it
      last_sent = -1;
      for (int i = 0; i < count; i++) begin
        expected.push_back(batch[i].stored ? (ref_valid(batch[i]
                           ) ? ST_DECODED : ST_INVALID) : ST_NO_DATA);
      end
      stalling = 1'b1;
      fork
        begin
          for (int i = 0; i < count; i++) begin
            bit first_with_id;
            if (batch[i].stored || chance(30)) continue;
            first_with_id = 1'b1;
            for (int j = last_sent + 1; j < i; j++) begin
              if (!batch[j].stored && batch[j].job_id == batch[i].job_id) first_with_id = 1'b0;
            end
            if (!first_with_id) continue;
            if (chance(20)) send_packet(9000 + i, $urandom_range(3, 1), 1'b0);
            if (ref_valid(batch[i])) begin
              send_packet(batch[i].job_id, packet_beats(batch[i]));
              packet_ends.push_back(sent_beats.size() - 1);
              expected[i] = ST_DECODED;
            end else begin
              send_packet(batch[i].job_id, $urandom_range(3, 1), 1'b0);
              expected[i] = ST_INVALID;
            end
            last_sent = i;
          end
          stalling = 1'b0;
        end
        while (stalling) begin
          rr_take_jobs = chance(70);
          wait_cycles($urandom_range(6, 1));
        end
      join
      rr_take_jobs = 1'b1;

      // stream jobs after the last packet end by the timeout
      if (last_sent < count - 1) begin
        reg_write(REG_NODATA_TIMEOUT, 32'd30);
      end
      for (int i = 0; i < count; i++) begin
        if (!batch[i].stored && i > last_sent && !ref_valid(batch[i])) expected[i] = ST_INVALID;
        if (!batch[i].stored && i < last_sent && expected[i] == ST_NO_DATA && !ref_valid(
                batch[i]
            )) begin
          expected[i] = ST_INVALID;
        end
        expect_token(batch[i], (base + i) % DRING_SIZE, expected[i]);
      end
      reg_write(REG_NODATA_TIMEOUT, 32'd0);
      expect_packets(packet_ends);
    end
    wait_idle();
  endtask

  task automatic test_completions();
    job_t        jobs         [$];
    logic [31:0] count_before;
    $display("completion ring");
    wait_idle();
    set_auto(1'b0);
    cpl_writes = 0;
    reg_read(REG_JOB_COUNT, count_before);
    reg_write(REG_INT_STATUS, 32'hF);
    reg_write(REG_CTRL, 32'h3);
    dring_tail = 0;
    posted.delete();

    // three records fill a ring of four; the fourth waits for the host
    fork
      for (int i = 0; i < 7; i++) begin
        fields_t f;
        f = random_fields(700 + i);
        if (i % 2 == 0) f = random_tb(f);
        if (i == 1) f = garble_dw5(f);
        post_descriptor(f);
        send_packet(f.job_id, 1);
        expect_token(f, i % DRING_SIZE, ST_DECODED);
        expect_beats();
      end
      for (int i = 0; i < 7; i++) begin
        job_t job;
        complete_next(job);
        jobs.push_back(job);
      end
      begin
        for (int waited = 0; cpl_writes < 3 && waited < 4000; waited++) @(posedge clk);
        wait_cycles(300);
        reg_expect(REG_CRING_TAIL, 3);
        if (cpl_writes != 3) fail($sformatf("%0d records written into a full ring", cpl_writes));
        for (int i = 0; i < 3; i++) begin
          if (mem[(CRING_BASE+32*i)>>5] != ref_record(jobs[i])) begin
            fail($sformatf("completion record %0d differs", i));
          end
        end
        reg_expect(REG_INT_STATUS, 32'h1, 32'h1);
        reg_write(REG_CRING_HEAD, 3);
        for (int waited = 0; cpl_writes < 6 && waited < 4000; waited++) @(posedge clk);
        wait_cycles(300);
        reg_expect(REG_CRING_TAIL, 2);
        reg_write(REG_CRING_HEAD, 2);
        for (int waited = 0; cpl_writes < 7 && waited < 4000; waited++) @(posedge clk);
        wait_cycles(100);
        reg_expect(REG_CRING_TAIL, 3);
      end
    join
    for (int i = 3; i < 7; i++) begin
      if (mem[(CRING_BASE+32*(i%CRING_SIZE))>>5] != ref_record(jobs[i])) begin
        fail($sformatf("completion record %0d differs", i));
      end
    end
    reg_expect(REG_JOB_COUNT, count_before + 7);
    reg_write(REG_CRING_HEAD, 3);
    set_auto(1'b1);
  endtask

  task automatic test_fetch_error();
    fields_t f;
    int      head;
    $display("descriptor fetch error");
    wait_idle();
    reg_write(REG_INT_STATUS, 32'hF);
    head = dring_tail;
    read_fault[(DRING_BASE+64*dring_tail+32)>>5] = 1'b1;
    f = random_fields(800);
    post_descriptor(f);
    wait_cycles(300);
    reg_expect(REG_STATUS, 32'h103, 32'h303);
    reg_expect(REG_INT_STATUS, 32'h2, 32'h2);
    if (!irq) fail("fatal interrupt not raised");
    reg_expect(REG_DRING_HEAD, head);
    read_fault.delete();

    // nothing more is fetched until a ring reset
    f = random_fields(801);
    post_descriptor(f);
    wait_cycles(300);
    reg_expect(REG_DRING_HEAD, head);
    set_auto(1'b0);
    reg_write(REG_CTRL, 32'h3);
    reg_expect(REG_CTRL, 32'h1);
    reg_expect(REG_STATUS, 32'h1, 32'h303);
    reg_expect(REG_DRING_HEAD, 0);
    reg_expect(REG_DRING_TAIL, 0);
    reg_expect(REG_CRING_TAIL, 0);
    reg_expect(REG_CRING_HEAD, 0);
    dring_tail = 0;
    posted.delete();
    reg_write(REG_INT_STATUS, 32'hF);
    set_auto(1'b1);

    // fetching resumes from slot 0
    f = random_fields(802);
    post_descriptor(f);
    send_packet(f.job_id, packet_beats(f));
    expect_token(f, 0, ST_DECODED);
    expect_beats();
  endtask

  task automatic test_completion_error();
    fields_t        f            [3];
    job_t           job;
    logic    [31:0] tail;
    logic    [31:0] count_before;
    int             base;
    int             head;
    $display("completion write error");
    wait_idle();
    set_auto(1'b0);
    cpl_writes = 0;
    reg_read(REG_CRING_TAIL, tail);
    reg_read(REG_JOB_COUNT, count_before);
    base = posted.size();
    for (int i = 0; i < 3; i++) begin
      f[i] = random_fields(900 + i);
      post_descriptor(f[i], i == 2);
    end
    for (int i = 0; i < 3; i++) begin
      send_packet(f[i].job_id, 1);
      expect_token(f[i], (base + i) % DRING_SIZE, ST_DECODED);
      expect_beats();
    end

    write_fault[(CRING_BASE+32*tail)>>5] = 1'b1;
    complete_next(job);
    wait_cycles(200);
    reg_expect(REG_STATUS, 32'h202, 32'h302);
    reg_expect(REG_CRING_TAIL, tail);
    write_fault.delete();

    // later records are dropped, the pipeline still drains
    complete_next(job);
    complete_next(job);
    wait_cycles(100);
    if (cpl_writes != 1) fail($sformatf("%0d completion writes after the error", cpl_writes));
    reg_expect(REG_JOB_COUNT, count_before);
    reg_expect(REG_STATUS, 32'h203, 32'h303);

    // and no further descriptor is fetched
    head = dring_tail;
    post_descriptor(random_fields(903));
    wait_cycles(300);
    reg_expect(REG_DRING_HEAD, head);

    reg_write(REG_CTRL, 32'h0);
    reg_write(REG_CTRL, 32'h2);
    reg_expect(REG_STATUS, 32'h1, 32'h303);
    reg_expect(REG_CRING_TAIL, 0);
    reg_write(REG_INT_STATUS, 32'hF);
    dring_tail = 0;
    posted.delete();
    set_auto(1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Offset image reference
  // ---------------------------------------------------------------------------
  // Entry n of a format-0 image is nibble n (byte n / 2, low nibble for even
  // n) with weight code 0. Entry n of a format-1 image is byte n. Bank word w
  // holds entries 8w to 8w + 7, the lowest in the low byte.
  localparam longint unsigned OFS_IMAGE0_BASE = OFS_BASE;
  localparam longint unsigned OFS_IMAGE0_NEAR_4K = OFS_BASE + 40'h2FE0;
  localparam longint unsigned OFS_IMAGE1_BASE = OFS_BASE + 40'h1_0000;
  localparam longint unsigned OFS_IMAGE1_NEAR_4K = OFS_BASE + 40'h2_0FE0;
  localparam int OFS_ENTRY_BYTES_1 = 10260;

  logic [COEF_WORD_W-1:0] ofs_expected_words[COEF_WORDS];
  logic [           31:0] ofs_expected_crc;
  bit                     ofs_expected_ok;
  logic [            1:0] ofs_valid_before;
  logic [            1:0] ofs_format_before;

  function automatic int image_bytes(input bit format);
    return format ? 10272 : 5152;
  endfunction

  function automatic logic [7:0] ref_entry(const ref logic [7:0] image[], input bit format,
                                           input int n);
    if (format) return image[n];
    return {4'b0000, (n % 2 == 1) ? image[n/2][7:4] : image[n/2][3:0]};
  endfunction

  function automatic logic [31:0] ref_image_crc(input logic [7:0] image[], input bit format);
    logic [7:0] bytes[];
    if (!format) return ref_crc32(image);
    bytes = new[image.size() + 1] (image);
    bytes[image.size()] = 8'h01;
    return ref_crc32(bytes);
  endfunction

  function automatic logic [7:0] mem_byte(input longint unsigned addr);
    longint unsigned beat;
    beat = addr >> 5;
    return mem.exists(beat) ? mem[beat][8*(addr%32)+:8] : 8'h00;
  endfunction

  task automatic put_image(input longint unsigned base, input logic [7:0] image[]);
    for (int beat = 0; beat < image.size() / 32; beat++) begin
      logic [255:0] data;
      for (int b = 0; b < 32; b++) data[8*b+:8] = image[32*beat+b];
      mem[(base>>5)+beat] = data;
    end
  endtask

  function automatic void random_image(ref logic [7:0] image[], input bit format);
    image = new[image_bytes(format)];
    foreach (image[i]) image[i] = 8'($urandom());
    // entries 0 and 15 in both fields
    image[0] = 8'h00;
    image[1] = 8'hFF;
    image[2] = 8'hF0;
    image[3] = 8'h0F;
    if (format) begin
      for (int i = OFS_ENTRY_BYTES_1; i < image.size(); i++) image[i] = 8'h00;
    end
  endfunction

  // Expected words, CRC result and beat count of a load of the memory at
  // base in the given format, with the expected CRC written to OFS_CRC
  task automatic ofs_prepare(input longint unsigned base, input bit format, input logic [31:0] crc,
                             input bit expect_ok);
    logic [7:0] seen  [];
    bit         fault;
    seen  = new[image_bytes(format)];
    fault = 1'b0;
    foreach (seen[i]) seen[i] = mem_byte(base + longint'(i));
    for (int beat = 0; beat < seen.size() / 32; beat++) begin
      if (read_fault.exists((base >> 5) + beat)) fault = 1'b1;
    end
    for (int w = 0; w < COEF_WORDS; w++) begin
      for (int i = 0; i < COEF_PER_WORD; i++) begin
        ofs_expected_words[w][8*i+:8] = ref_entry(seen, format, COEF_PER_WORD * w + i);
      end
    end
    ofs_expected_crc = ref_image_crc(seen, format);
    ofs_expected_ok  = !fault && crc == ofs_expected_crc;
    if (ofs_expected_ok != expect_ok) begin
      fail($sformatf(
           "test setup: load at %h format %0d expected to %s",
           base,
           format,
           expect_ok ? "pass" : "fail"
           ));
    end

    foreach (ofs_words[w]) ofs_words[w] = 'x;
    ofs_word_count      = 0;
    ofs_beats_requested = 0;
    ofs_beats_read      = 0;
    ofs_next_read       = base;
    ofs_track           = 1'b1;
    ofs_valid_before    = bank_valid_model;
    ofs_format_before   = bank_format_model;
    reg_write(REG_OFS_ADDR_LO, 32'(base));
    reg_write(REG_OFS_ADDR_HI, 32'(base >> 32));
    reg_write(REG_OFS_CRC, crc);
  endtask

  // Checks of a load started after ofs_prepare, once it has ended
  task automatic ofs_check(input string name, input int done_before, input bit bank,
                           input bit format);
    int          beats;
    logic [31:0] status;
    beats = format ? OFS_IMAGE1_BEATS : OFS_IMAGE0_BEATS;
    wait (ofs_done_count == done_before + 1);
    wait_cycles(2);
    ofs_track = 1'b0;
    if (ofs_ok != ofs_expected_ok) begin
      fail($sformatf("%s: ok %0d, expected %0d", name, ofs_ok, ofs_expected_ok));
    end
    if (ofs_req_bank != bank) fail($sformatf("%s: loaded bank %0d", name, ofs_req_bank));
    if (ofs_req_format != format) fail($sformatf("%s: format %0d", name, ofs_req_format));
    if (ofs_beats_requested != beats || ofs_beats_read != beats) begin
      fail($sformatf(
           "%s: %0d beats requested and %0d read, expected %0d",
           name,
           ofs_beats_requested,
           ofs_beats_read,
           beats
           ));
    end
    if (ofs_word_count != COEF_WORDS) begin
      fail($sformatf("%s: %0d bank words written", name, ofs_word_count));
    end
    for (int w = 0; w < COEF_WORDS; w++) begin
      if (ofs_words[w] !== ofs_expected_words[w]) begin
        fail($sformatf(
             "%s: bank word %0d is %h, expected %h", name, w, ofs_words[w], ofs_expected_words[w]));
        break;
      end
    end
    if (ofs_done_count != done_before + 1)
      fail($sformatf("%s: %0d loads ended", name, ofs_done_count - done_before));

    // STATUS bank bits: the loaded bank by the result, the other unchanged
    begin
      logic [1:0] valid;
      logic [1:0] formats;
      valid         = ofs_valid_before;
      formats       = ofs_format_before;
      valid[bank]   = ofs_expected_ok;
      formats[bank] = ofs_expected_ok && format;
      reg_read(REG_STATUS, status);
      if (status[STAT_OFS_BUSY] || status[STAT_BANK1_VALID:STAT_BANK0_VALID] != valid
          || status[STAT_BANK1_FORMAT:STAT_BANK0_FORMAT] != formats) begin
        fail($sformatf(
             "%s: STATUS %08h, banks valid %b format %b expected", name, status, valid, formats));
      end
    end
    reg_expect(REG_INT_STATUS, 32'h4, 32'h4);
    reg_write(REG_INT_STATUS, 32'h4);
    $display("  %s: %0d cycles from grant to done", name, ofs_load_cycles);
  endtask

  // One load from start to end
  task automatic ofs_run(input string name, input longint unsigned base, input bit bank,
                         input bit format, input logic [31:0] crc, input bit expect_ok);
    int done_before;
    done_before = ofs_done_count;
    ofs_prepare(base, format, crc, expect_ok);
    reg_write(REG_OFS_CTRL,
              (32'(format) << OFS_CTRL_FORMAT) | (32'(bank) << OFS_CTRL_BANK) | 32'h1);
    reg_expect(REG_STATUS, 32'h4, 32'h4);
    ofs_check(name, done_before, bank, format);
  endtask

  // ---------------------------------------------------------------------------
  // Offset load tests
  // ---------------------------------------------------------------------------
  task automatic test_offset_load();
    logic [ 7:0] image       [];
    logic [31:0] crc;
    int          done_before;
    $display("offset table load, format 0");
    random_image(image, 1'b0);
    put_image(OFS_IMAGE0_BASE, image);
    put_image(OFS_IMAGE0_NEAR_4K, image);
    crc = ref_image_crc(image, 1'b0);

    ofs_run("format 0", OFS_IMAGE0_BASE, 1'b1, 1'b0, crc, 1'b1);
    ofs_run("format 0, CRC mismatch", OFS_IMAGE0_BASE, 1'b1, 1'b0, crc ^ 32'h10, 1'b0);
    read_fault[(OFS_IMAGE0_BASE>>5)+100] = 1'b1;
    ofs_run("format 0, read error", OFS_IMAGE0_BASE, 1'b1, 1'b0, crc, 1'b0);
    read_fault.delete();
    ofs_run("format 0, below 4 KiB", OFS_IMAGE0_NEAR_4K, 1'b1, 1'b0, crc, 1'b1);

    // a second start while busy is ignored, its bank field is written
    done_before = ofs_done_count;
    ofs_prepare(OFS_IMAGE0_BASE, 1'b0, crc, 1'b1);
    reg_write(REG_OFS_CTRL, 32'h11);
    reg_expect(REG_STATUS, 32'h4, 32'h5);
    reg_write(REG_OFS_CTRL, 32'h1);
    reg_expect(REG_OFS_CTRL, 32'h0);
    ofs_check("format 0, start while busy", done_before, 1'b1, 1'b0);
    wait_cycles(50);
    if (ofs_done_count != done_before + 1) fail("an ignored start ran a load");
  endtask

  task automatic test_offset_formats();
    logic [ 7:0] image1      [];
    logic [ 7:0] image0      [];
    logic [ 7:0] head        [];
    logic [31:0] crc1;
    logic [31:0] crc0;
    logic [31:0] data;
    int          done_before;
    $display("offset table load, format 1 and mismatched formats");
    random_image(image1, 1'b1);
    put_image(OFS_IMAGE1_BASE, image1);
    put_image(OFS_IMAGE1_NEAR_4K, image1);
    crc1 = ref_image_crc(image1, 1'b1);
    random_image(image0, 1'b0);
    put_image(OFS_IMAGE0_BASE, image0);
    crc0 = ref_image_crc(image0, 1'b0);

    // format field read back, reset value checked after reset
    reg_expect(REG_OFS_CTRL, 32'h0);
    reg_write(REG_OFS_CTRL, 32'h100);
    reg_expect(REG_OFS_CTRL, 32'h100);
    reg_write(REG_OFS_CTRL, 32'hFFFF_FFFE);
    reg_expect(REG_OFS_CTRL, 32'h110);
    reg_write(REG_OFS_CTRL, 32'h0, 1'b0, 4'b0001);
    reg_expect(REG_OFS_CTRL, 32'h100);
    reg_write(REG_OFS_CTRL, 32'h0, 1'b0, 4'b0010);
    reg_expect(REG_OFS_CTRL, 32'h0);
    reg_expect(REG_STATUS, 32'h0, 32'h4);

    ofs_run("format 1", OFS_IMAGE1_BASE, 1'b0, 1'b1, crc1, 1'b1);
    ofs_run("format 1, bank 1", OFS_IMAGE1_NEAR_4K, 1'b1, 1'b1, crc1, 1'b1);
    ofs_run("format 1, CRC mismatch", OFS_IMAGE1_BASE, 1'b1, 1'b1, crc1 ^ 32'h8000_0000, 1'b0);
    read_fault[(OFS_IMAGE1_BASE>>5)+300] = 1'b1;
    ofs_run("format 1, read error", OFS_IMAGE1_BASE, 1'b1, 1'b1, crc1, 1'b0);
    read_fault.delete();

    // the CRC without the format byte does not pass a format-1 load
    begin
      logic [31:0] plain;
      plain = ref_crc32(image1);
      ofs_run("format 1, CRC without format byte", OFS_IMAGE1_BASE, 1'b0, 1'b1, plain, 1'b0);
    end

    // format 0 after format 1 in the same bank
    ofs_run("format 1 then format 0", OFS_IMAGE1_BASE, 1'b1, 1'b1, crc1, 1'b1);
    ofs_run("format 0 over format 1", OFS_IMAGE0_BASE, 1'b1, 1'b0, crc0, 1'b1);

    // mismatched formats, each with the checksum its image was made for
    ofs_run("format-1 image loaded as format 0", OFS_IMAGE1_BASE, 1'b0, 1'b0, crc1, 1'b0);
    ofs_run("format-0 image loaded as format 1", OFS_IMAGE0_BASE, 1'b1, 1'b1, crc0, 1'b0);

    // A host that computes a format-0 checksum over the first 5,152 bytes of
    // a format-1 image cannot be detected, and the load passes.
    head = new[image_bytes(1'b0)];
    foreach (head[i]) head[i] = image1[i];
    ofs_run("format-1 image with a format-0 checksum", OFS_IMAGE1_BASE, 1'b0, 1'b0, ref_crc32(head),
            1'b1);

    // a start while busy keeps its bank and format for the next load
    done_before = ofs_done_count;
    ofs_prepare(OFS_IMAGE1_BASE, 1'b1, crc1, 1'b1);
    reg_write(REG_OFS_CTRL, 32'h111);
    reg_expect(REG_STATUS, 32'h4, 32'h4);
    reg_write(REG_OFS_CTRL, 32'h001);
    reg_expect(REG_OFS_CTRL, 32'h000);
    reg_write(REG_OFS_CTRL, 32'h101);
    reg_expect(REG_OFS_CTRL, 32'h100);
    ofs_check("format 1, start while busy", done_before, 1'b1, 1'b1);
    wait_cycles(50);
    if (ofs_done_count != done_before + 1) fail("an ignored start ran a load");

    // start alone, bank from the written byte, format kept from the ignored write
    done_before = ofs_done_count;
    ofs_prepare(OFS_IMAGE1_BASE, 1'b1, crc1, 1'b1);
    reg_write(REG_OFS_CTRL, 32'h001, 1'b0, 4'b0001);
    ofs_check("format 1 kept from an ignored start", done_before, 1'b0, 1'b1);

    // STATUS format bits follow the banks' format outputs
    wait_idle();
    for (int valid = 0; valid < 4; valid++) begin
      for (int formats = 0; formats < 4; formats++) begin
        if ((formats & ~valid) != 0) continue;
        bank_valid_model  <= 2'(valid);
        bank_format_model <= 2'(formats);
        wait_cycles(1);
        reg_read(REG_STATUS, data);
        if (data[7:4] != 4'((formats << 2) | valid)) begin
          fail($sformatf("STATUS %08h with banks valid %b format %b", data, 2'(valid), 2'(formats)
               ));
        end
      end
    end
    bank_valid_model  <= 2'b00;
    bank_format_model <= 2'b00;
    wait_cycles(1);
    reg_write(REG_OFS_CTRL, 32'h0);
  endtask

  task automatic test_concurrent_traffic();
    logic    [31:0] count_before;
    logic    [31:0] count;
    fields_t        f;
    int             first;
    int             loads_before;
    $display("concurrent requesters");
    wait_idle();
    reg_read(REG_JOB_COUNT, count_before);
    loads_before   = ofs_done_count;
    soft_enable    = 1'b1;
    ofs_word_count = 0;
    reg_write(REG_CTRL, 32'h1);
    reg_write(REG_OFS_CRC, 32'h0);
    reg_write(REG_OFS_CTRL, 32'h1);
    for (int i = 0; i < 8; i++) begin
      first = posted.size();
      f = random_fields(1000 + i);
      post_descriptor(f);
      send_packet(f.job_id, packet_beats(f), 1'b1);
      expect_token(f, first % DRING_SIZE, ST_DECODED);
      expect_beats();
    end
    for (int polls = 0; polls < 2000; polls++) begin
      reg_read(REG_JOB_COUNT, count);
      if (count == count_before + 8) break;
    end
    if (count != count_before + 8)
      fail($sformatf("JOB_COUNT %0d, expected %0d", count, count_before + 8));
    wait (ofs_done_count == loads_before + 1);
    soft_enable = 1'b0;
    wait_cycles(600);
    if (soft_reads == 0 || soft_writes == 0) begin
      fail($sformatf("soft-buffer model ran %0d reads and %0d writes", soft_reads, soft_writes));
    end
    reg_expect(REG_STATUS, 32'h1, 32'h7);
  endtask

  task automatic reset_block();
    set_auto(1'b0);
    rst_n         <= 1'b0;
    s_llr_tvalid  <= 1'b0;
    done_in.valid <= 1'b0;
    psel          <= 1'b0;
    penable       <= 1'b0;
    soft_enable = 1'b0;
    @(negedge clk);
    if (irq) fail("irq high in reset");
    wait_cycles(4);
    tokens.delete();
    token_cycle.delete();
    in_pipe.delete();
    beats.delete();
    beat_lasts.delete();
    sent_beats.delete();
    posted.delete();
    dring_tail = 0;
    rst_n <= 1'b1;
  endtask

  task automatic test_reset_in_traffic();
    logic    [31:0] data;
    bit             error;
    fields_t        f;
    job_t           job;
    $display("reset in mid-traffic");
    soft_enable = 1'b1;
    reg_write(REG_CTRL, 32'h5);
    reg_write(REG_OFS_CTRL, 32'h111);
    ofs_word_count = 0;
    if (!irq) fail("irq low before reset with causes enabled");
    f = random_fields(1200);
    post_descriptor(f);
    fork
      begin
        send_packet(f.job_id, packet_beats(f));
      end
      begin
        complete_next(job);
      end
      begin
        wait_cycles($urandom_range(40, 10));
      end
    join_any
    disable fork;

    // the memory model and every requester are reset together
    reset_block();

    // an access in the first cycle after reset
    apb_access(1'b0, REG_ID, '0, 4'h0, data, error);
    if (data != ID_VALUE || error) fail("first access after reset");
    reg_expect(REG_CTRL, 32'h0);
    reg_expect(REG_OFS_CTRL, 32'h0);
    if (pair_disable !== 1'b0) fail("pair_disable not cleared by reset");
    reg_expect(REG_DRING_SIZE, 32'd0);
    reg_expect(REG_CRING_SIZE, 32'd0);
    reg_expect(REG_DRING_HEAD, 32'd0);
    reg_expect(REG_CRING_TAIL, 32'd0);
    reg_expect(REG_STATUS, 32'h1, 32'h307);
    reg_expect(REG_JOB_COUNT, 32'h0);

    // rings set up again and one job through
    reg_write(REG_DRING_BASE_LO, 32'(DRING_BASE));
    reg_write(REG_DRING_BASE_HI, 32'(DRING_BASE >> 32));
    reg_write(REG_DRING_SIZE, DRING_SIZE);
    reg_write(REG_CRING_BASE_LO, 32'(CRING_BASE));
    reg_write(REG_CRING_BASE_HI, 32'(CRING_BASE >> 32));
    reg_write(REG_CRING_SIZE, CRING_SIZE);
    reg_write(REG_CTRL, 32'h1);
    f = random_fields(1202);
    post_descriptor(f);
    send_packet(f.job_id, packet_beats(f));
    expect_token(f, 0, ST_DECODED);
    expect_beats();
    cpl_writes = 0;
    complete_next(job);
    wait_cycles(200);
    reg_expect(REG_CRING_TAIL, 32'd1);
    reg_expect(REG_JOB_COUNT, 32'd1);
  endtask

  // A completion ring of one entry is always full, so the record waits.
  task automatic test_disabled_cring();
    fields_t f;
    job_t    job;
    $display("completion ring below two entries");
    wait_idle();
    reg_write(REG_CRING_SIZE, 32'd1);
    f = random_fields(1300);
    post_descriptor(f);
    send_packet(f.job_id, 1);
    expect_token(f, 1, ST_DECODED);
    expect_beats();
    cpl_writes = 0;
    fork
      complete_next(job);
    join_none
    wait_cycles(300);
    if (cpl_writes != 0) fail("record written into a ring of one entry");
    reg_expect(REG_STATUS, 32'h0, 32'h1);
    reg_expect(REG_CRING_TAIL, 32'd0);
    disable fork;
    reset_block();
    reg_expect(REG_CRING_SIZE, 32'd0);
  endtask

  // The completion writer and the soft-buffer requester present their first
  // write addresses in the same cycle after reset. The soft-buffer address is
  // raised in the same time step as the completion address, so the arbiter
  // sees both at once, and round-robin from reset grants the lower ID first.
  task automatic test_aw_after_reset();
    fields_t     f;
    job_t        job;
    soft_burst_t burst;
    $display("write address order after reset");
    reset_block();
    reg_write(REG_DRING_BASE_LO, 32'(DRING_BASE));
    reg_write(REG_DRING_BASE_HI, 32'(DRING_BASE >> 32));
    reg_write(REG_DRING_SIZE, DRING_SIZE);
    reg_write(REG_CRING_BASE_LO, 32'(CRING_BASE));
    reg_write(REG_CRING_BASE_HI, 32'(CRING_BASE >> 32));
    reg_write(REG_CRING_SIZE, CRING_SIZE);
    reg_write(REG_CTRL, 32'h1);
    f = random_fields(1400);
    post_descriptor(f);
    send_packet(f.job_id, packet_beats(f));
    expect_token(f, 0, ST_DECODED);
    expect_beats();
    if (first_aw_id >= 0) fail("write address before the completion");
    cpl_writes = 0;
    fork
      complete_next(job);
      begin
        @(posedge cpl_axi.awvalid);
        burst.slot = 0;
        burst.len  = 1;
        burst.sent = 0;
        soft_busy[burst.slot]++;
        if (soft_written_beats[burst.slot] < burst.len) soft_written_beats[burst.slot] = burst.len;
        soft_w_q.push_back(burst);
        soft_b_q.push_back(burst.slot);
        soft_axi.awvalid = 1'b1;
        soft_axi.awid    = AXI_ID_SOFT;
        soft_axi.awaddr  = SOFT_BASE;
        soft_axi.awlen   = '0;
      end
    join
    for (int waited = 0; (cpl_writes == 0 || soft_busy[0] != 0) && waited < 2000; waited++) begin
      @(posedge clk);
    end
    if (first_aw_id != int'(AXI_ID_SOFT)) begin
      fail($sformatf(
           "first write address after reset has ID %0d, expected %0d", first_aw_id, AXI_ID_SOFT));
    end
    if (cpl_writes != 1 || soft_busy[0] != 0) begin
      fail($sformatf(
           "%0d records and %0d soft-buffer bursts open after the contest", cpl_writes, soft_busy[0]
           ));
    end
    wait_cycles(200);
    reg_expect(REG_CRING_TAIL, 32'd1);
  endtask

  // ---------------------------------------------------------------------------
  // Trace area rule
  // ---------------------------------------------------------------------------
  task automatic trace_case(input string name, input fields_t f, input bit intended);
    if (ref_valid(f) != intended) begin
      fail($sformatf("test setup: %s is %0s", name, intended ? "invalid" : "valid"));
    end
    post_descriptor(f);
    if (f.stored != 0) begin
      expect_token(f, (posted.size() - 1) % DRING_SIZE, intended ? ST_DECODED : ST_INVALID);
    end else if (intended) begin
      send_packet(f.job_id, packet_beats(f));
      expect_token(f, (posted.size() - 1) % DRING_SIZE, ST_DECODED);
      expect_beats();
    end else begin
      send_packet(f.job_id, 2, 1'b0);
      expect_token(f, (posted.size() - 1) % DRING_SIZE, ST_INVALID);
    end
  endtask

  function automatic fields_t trace_fields(input int job_id, input bit stored, input bit trace,
                                           input longint unsigned addr);
    fields_t f;
    f            = stored ? stored_fields(job_id) : random_fields(job_id);
    f.trace      = trace;
    f.trace_addr = addr;
    return f;
  endfunction

  task automatic test_trace_rule();
    fields_t f;
    int      id;
    string   kind;
    $display("trace area rule");
    wait_idle();
    set_auto(1'b1);
    id = 1800;
    for (int stored = 0; stored < 2; stored++) begin
      kind = stored ? "stored" : "stream";
      trace_case({kind, ", traced, aligned"}, trace_fields(id++, stored, 1, trace_area()), 1'b1);
      for (int b = 0; b < TRACE_ALIGN_W; b++) begin
        trace_case($sformatf("%s, traced, address bit %0d", kind, b), trace_fields(
                   id++, stored, 1, trace_area() | (longint'(1) << b)), 1'b0);
      end
      trace_case({kind, ", traced, address bits 6:0 set"}, trace_fields(
                 id++, stored, 1, trace_area() + TRACE_AREA_BYTES - 1), 1'b0);
      f = trace_fields(id++, stored, 1, 40'hFF_FFFF_FF80);
      f.dw13_reserved = '1;
      trace_case({kind, ", traced, top area, dw13 bits 31:8 set"}, f, 1'b1);
      trace_case({kind, ", untraced, address off the boundary"}, trace_fields(
                 id++, stored, 0, trace_area() + 1), 1'b1);
      f = trace_fields(id++, stored, 0, 40'hFF_FFFF_FFFF);
      f.dw13_reserved = '1;
      trace_case({kind, ", untraced, dw12 and dw13 all ones"}, f, 1'b1);
      f = trace_fields(id++, stored, 1, trace_area() + 64);
      f = break_field(f, 9);
      trace_case({kind, ", traced off the boundary, min_iter 0"}, f, 1'b0);
    end

    // a marked job meeting every TB rule still needs its trace area aligned
    f = random_tb(trace_fields(id++, 0, 1, trace_area() + 32));
    if (f.tb_mark != 0) trace_case("marked, traced off the boundary", f, 1'b0);

    // random descriptors, half with traces, some breaking a rule
    for (int i = 0; i < 24; i++) begin
      f = random_fields(id++);
      if (chance(50)) begin
        f.trace      = 1;
        f.trace_addr = trace_area();
      end
      if (chance(30)) f = break_field(f, $urandom_range(RULES - 1, 0));
      trace_case($sformatf("random %0d", i), f, ref_valid(f));
    end
    wait_head(dring_tail);
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Traces and records
  // ---------------------------------------------------------------------------
  localparam logic [AXI_DATA_W-1:0] UNWRITTEN = {8{32'h5A5A_C3C3}};
  localparam int TRACE_CRING_SIZE = 16;
  localparam int SLOW = 300;

  typedef struct {
    bit           trace;
    bit           stored;
    status_code_e code;
    int           fault_beat;
    int           slow;
  } trace_spec_t;

  typedef int int_queue_t[$];

  fields_t run_fields[$];
  job_t    run_jobs  [$];
  trace_t  run_words [$];
  int      run_id;
  int      ring_next;

  function automatic trace_spec_t trace_spec(input bit trace, input status_code_e code = ST_DECODED,
                                             input int fault_beat = -1, input int slow = 0,
                                             input bit stored = 1'b0);
    trace_spec_t spec;
    spec.trace      = trace;
    spec.stored     = stored;
    spec.code       = code;
    spec.fault_beat = fault_beat;
    spec.slow       = slow;
    return spec;
  endfunction

  function automatic trace_spec_t random_spec();
    status_code_e codes[6] = '{
        ST_DECODED,
        ST_DECODED,
        ST_NO_DATA,
        ST_DEADLINE,
        ST_INVALID,
        ST_BANK_INVALID
    };
    return trace_spec(
        chance(
            50
        ),
        codes[$urandom_range(
            5, 0
        )],
        chance(
            20
        ) ? $urandom_range(
            3, 0
        ) : -1,
        chance(
            30
        ) ? $urandom_range(
            400, 50
        ) : 0,
        chance(
            20)
    );
  endfunction

  function automatic trace_t random_words();
    trace_t words;
    for (int i = 0; i < TRACE_WORDS; i++) words[i] = $urandom();
    return words;
  endfunction

  // Posts the jobs and takes their tokens. Each trace area starts unwritten,
  // and a fault or a slow response is set on the area's burst.
  task automatic trace_post(input trace_spec_t specs[$]);
    int first;
    run_fields.delete();
    run_jobs.delete();
    run_words.delete();
    first = posted.size();
    foreach (specs[k]) begin
      fields_t         f;
      longint unsigned area;
      f    = trace_fields(run_id++, specs[k].stored, specs[k].trace, trace_area());
      area = f.trace_addr >> 5;
      for (int b = 0; b < TRACE_BEATS; b++) mem[area+b] = UNWRITTEN;
      if (specs[k].fault_beat >= 0) write_fault[area+specs[k].fault_beat] = 1'b1;
      if (specs[k].slow > 0) b_extra[area] = specs[k].slow;
      run_fields.push_back(f);
      post_descriptor(f, k == specs.size() - 1);
    end
    foreach (specs[k]) begin
      if (specs[k].stored == 0) send_packet(run_fields[k].job_id, 1, 1'b0);
      expect_token(run_fields[k], (first + k) % DRING_SIZE, ST_DECODED);
    end
    beats.delete();
    beat_lasts.delete();
  endtask

  // Hands on the next job taken by rate recovery, with its words as the
  // output stage gives them: words only for a decode.
  task automatic trace_hand_on(input trace_spec_t spec);
    job_t   job;
    trace_t words;
    if (in_pipe.size() == 0) begin
      fail("no job to hand on");
      return;
    end
    job             = done_result(in_pipe.pop_front());
    job.status.code = spec.code;
    words           = (spec.code == ST_DECODED) ? random_words() : '0;
    offer_done(job, words);
    run_jobs.push_back(job);
    run_words.push_back(words);
  endtask

  task automatic trace_run(input trace_spec_t specs[$]);
    trace_post(specs);
    foreach (specs[k]) trace_hand_on(specs[k]);
  endtask

  // Records in job order with trace_error, and every trace area, once idle
  task automatic trace_check(input string name, input trace_spec_t specs[$]);
    wait_idle();
    foreach (run_jobs[k]) begin
      logic            [CPL_W-1:0] expected;
      bit                          traced;
      longint unsigned             area;
      int                          entry;
      traced                    = gets_trace(run_jobs[k]);
      expected                  = ref_record(run_jobs[k]);
      expected[CPL_TRACE_ERROR] = traced && specs[k].fault_beat >= 0;
      entry                     = (ring_next + k) % TRACE_CRING_SIZE;
      if (mem[(CRING_BASE+32*entry)>>5] != expected) begin
        fail($sformatf("%s: record %0d (job %0d) differs", name, k, run_jobs[k].desc.job_id));
      end
      area = run_fields[k].trace_addr >> 5;
      for (int b = 0; b < TRACE_BEATS; b++) begin
        if (mem[area+b] != (traced ? run_words[k][8*b+:8] : UNWRITTEN)) begin
          fail($sformatf(
               "%s: trace beat %0d of job %0d differs (%0s)",
               name,
               b,
               run_jobs[k].desc.job_id,
               traced ? "traced" : "untraced"
               ));
        end
      end
    end
    if (traces_due.size() != 0)
      fail($sformatf("%s: %0d traces never written", name, traces_due.size()));
    ring_next = (ring_next + run_jobs.size()) % TRACE_CRING_SIZE;
    reg_expect(REG_CRING_TAIL, ring_next);
    reg_expect(REG_STATUS, 32'h1, 32'h303);
    reg_write(REG_CRING_HEAD, ring_next);
    write_fault.delete();
  endtask

  function automatic int trace_response(input int k);
    int id;
    id = int'(run_fields[k].job_id);
    return trace_b_cycle.exists(id) ? trace_b_cycle[id] : -1;
  endfunction

  // hand-on cycle of every job of the run
  function automatic int_queue_t hand_on_cycles();
    int_queue_t cycles;
    foreach (run_fields[k]) cycles.push_back(handon_cycle[run_fields[k].job_id]);
    return cycles;
  endfunction

  task automatic test_traces();
    trace_spec_t        specs        [$];
    logic        [31:0] count_before;
    int                 response;
    int                 handed       [$];
    $display("traces and records");
    wait_idle();
    set_auto(1'b0);
    if (in_pipe.size() != 0) fail("test setup: jobs left in the pipeline");
    reg_write(REG_CRING_SIZE, TRACE_CRING_SIZE);
    reg_read(REG_JOB_COUNT, count_before);
    ring_next = 0;
    run_id    = 2000;

    // a slow trace response holds the later records only, not their hand-on
    specs = '{trace_spec(1, ST_DECODED, -1, SLOW), trace_spec(0), trace_spec(0), trace_spec(0)};
    trace_run(specs);
    trace_check("slow trace, then untraced jobs", specs);
    response = trace_response(0);
    handed   = hand_on_cycles();
    if (response < 0) fail("slow trace: no trace response seen");
    for (int k = 1; k < specs.size(); k++) begin
      if (handed[k] >= response) begin
        fail($sformatf(
             "untraced job %0d handed on in cycle %0d, after the trace response in %0d",
             k,
             handed[k],
             response
             ));
      end
    end
    $display("  untraced jobs handed on %0d cycles before the slow trace response",
             response - handed[$]);

    // trace errors on the first and the last beat, codes without a decode,
    // an INVALID job with the trace bit, stored jobs
    specs = '{
        trace_spec(1, ST_DECODED, 0),
        trace_spec(0),
        trace_spec(1, ST_DECODED, 3),
        trace_spec(1, ST_NO_DATA),
        trace_spec(1, ST_INVALID),
        trace_spec(1, ST_DECODED, -1, 0, 1),
        trace_spec(1, ST_DEADLINE, 1, 0, 1),
        trace_spec(1, ST_LENGTH_ERROR, -1, SLOW)
    };
    trace_run(specs);
    trace_check("trace errors and codes", specs);

    // a full queue refuses the fifth job until the first record can go
    specs = '{
        trace_spec(1, ST_DECODED, -1, SLOW),
        trace_spec(1, ST_DECODED, -1, SLOW),
        trace_spec(1, ST_DECODED, -1, SLOW),
        trace_spec(1, ST_DECODED, -1, SLOW),
        trace_spec(1, ST_DECODED, -1, SLOW),
        trace_spec(0)
    };
    trace_run(specs);
    response = trace_response(0);
    handed   = hand_on_cycles();
    if (response < 0) fail("full queue: no first trace response before the fifth hand-on");
    for (int k = 1; k < TRACE_QUEUE_DEPTH; k++) begin
      if (handed[k] >= response) begin
        fail($sformatf(
             "job %0d handed on in cycle %0d, after the first trace response in %0d",
             k,
             handed[k],
             response
             ));
      end
    end
    if (handed[TRACE_QUEUE_DEPTH] <= response) begin
      fail($sformatf(
           "fifth job handed on in cycle %0d into a full queue, trace response in %0d",
           handed[TRACE_QUEUE_DEPTH],
           response
           ));
    end
    $display("  fifth job handed on %0d cycles after the first trace response",
             handed[TRACE_QUEUE_DEPTH] - response);
    trace_check("full queue", specs);

    // random mixes
    for (int round = 0; round < 6; round++) begin
      specs.delete();
      repeat ($urandom_range(8, 1)) specs.push_back(random_spec());
      trace_run(specs);
      trace_check($sformatf("random mix %0d", round), specs);
    end
    reg_expect(REG_JOB_COUNT, count_before + 32'(run_id - 2000));
  endtask

  // A record error while traced jobs wait: the queued jobs and a later one
  // leave without trace or record. The first traced job's burst is already
  // on the channel, held by the memory, and completes. Its last beat is taken
  // a given number of cycles before the error response. With a lead of 1 the
  // channel comes free in the response's own cycle, and from a lead of 2 the
  // second traced job's burst starts before the response.
  task automatic fatal_case(input int lead);
    trace_spec_t            specs          [$];
    logic            [31:0] count_before;
    longint unsigned        record_beat;
    int                     traces_before;
    int                     records_before;
    int                     entry;
    int                     waited;
    int                     ready_pct;
    int                     traces;
    traces = (lead >= 2) ? 2 : 1;
    wait_idle();
    set_auto(1'b0);
    reg_read(REG_JOB_COUNT, count_before);
    for (int i = 0; i < TRACE_CRING_SIZE; i++) mem[(CRING_BASE+32*i)>>5] = UNWRITTEN;
    specs = '{trace_spec(0), trace_spec(1), trace_spec(1), trace_spec(1)};
    trace_post(specs);
    entry                    = ring_next;
    record_beat              = (CRING_BASE + 32 * entry) >> 5;
    write_fault[record_beat] = 1'b1;
    traces_before            = trace_writes;
    records_before           = cpl_records;
    b_hold                   = 1'b1;

    // the record goes, and its error response is held
    trace_hand_on(specs[0]);
    for (waited = 0; cpl_records == records_before && waited < 2000; waited++) @(posedge clk);
    w_hold = 1'b1;
    trace_hand_on(specs[1]);
    trace_hand_on(specs[2]);
    for (waited = 0; write_q.size() == 0 && waited < 2000; waited++) @(posedge clk);
    for (waited = 0; bresp_q.size() == 0 && waited < 2000; waited++) @(posedge clk);
    wait_cycles(60);
    if (trace_writes != traces_before + 1) begin
      fail($sformatf(
           "lead %0d: %0d traces on the channel, expected 1", lead, trace_writes - traces_before));
    end

    // four beats at full rate, the response lead cycles after the last
    ready_pct     = mem_ready_pct;
    mem_ready_pct = 100;
    @(negedge clk);
    w_hold = 1'b0;
    repeat (TRACE_BEATS - 1 + lead) @(negedge clk);
    b_hold  = 1'b0;
    b_force = 1'b1;
    @(negedge clk);
    b_force       = 1'b0;
    mem_ready_pct = ready_pct;
    for (waited = 0; !tb_halted && waited < 2000; waited++) @(posedge clk);
    if (!tb_halted) fail($sformatf("lead %0d: record error response never came", lead));
    trace_hand_on(specs[3]);
    wait_idle();

    if (trace_writes != traces_before + traces) begin
      fail($sformatf(
           "lead %0d: %0d traces written, expected %0d", lead, trace_writes - traces_before, traces
           ));
    end
    for (int k = 1 + traces; k < specs.size(); k++) begin
      for (int b = 0; b < TRACE_BEATS; b++) begin
        if (mem[(run_fields[k].trace_addr>>5)+b] != UNWRITTEN) begin
          fail($sformatf("lead %0d: trace of dropped job %0d written", lead, k));
        end
      end
    end
    for (int i = 1; i < TRACE_CRING_SIZE; i++) begin
      if (mem[(CRING_BASE+32*((entry+i)%TRACE_CRING_SIZE))>>5] != UNWRITTEN) begin
        fail($sformatf(
             "lead %0d: record written into entry %0d after the error",
             lead,
             (entry + i) % TRACE_CRING_SIZE
             ));
      end
    end
    reg_expect(REG_STATUS, 32'h203, 32'h303);
    reg_expect(REG_CRING_TAIL, entry);
    reg_expect(REG_JOB_COUNT, count_before);
    write_fault.delete();

    reg_write(REG_CTRL, 32'h0);
    reg_write(REG_CTRL, 32'h2);
    reg_expect(REG_STATUS, 32'h1, 32'h303);
    reg_write(REG_INT_STATUS, 32'hF);
    reg_write(REG_CTRL, 32'h1);
    dring_tail = 0;
    posted.delete();
    ring_next = 0;
  endtask

  task automatic test_trace_fatal();
    $display("record error with traced jobs queued");
    for (int lead = 0; lead <= 3; lead++) fatal_case(lead);
  endtask

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------
  task automatic test_counters();
    logic [11:0] read_only[7] = '{
        REG_DECODE_COUNT,
        REG_ITER_COUNT,
        REG_ET_COUNT,
        REG_CRC_FAIL_COUNT,
        REG_SKIP_COUNT,
        REG_CAPPED_COUNT,
        REG_BUSY_CYCLES
    };
    trace_spec_t specs[$];
    logic [31:0] data;
    int clear_at;
    bit error;
    int waited;
    $display("event counters");
    wait_idle();
    set_auto(1'b0);

    // read-only, and count_clear reads 0
    foreach (read_only[i]) reg_write(read_only[i], 32'hFFFF_FFFF, 1'b1);
    reg_write(REG_CTRL, 32'h9);
    clear_at = apb_cycle;
    reg_expect(REG_CTRL, 32'h1);
    check_counters("clear at idle", clear_at);

    // a byte strobe without bit 3 clears nothing
    specs = '{trace_spec(0)};
    trace_run(specs);
    trace_check("one record", specs);
    reg_write(REG_CTRL, 32'h9, 1'b0, 4'b1110);
    check_counters("clear with byte 0 off", clear_at);

    // records of every kind while the decoder is busy at random, cleared in
    // mid-traffic
    busy_random = 1'b1;
    for (int round = 0; round < 4; round++) begin
      specs.delete();
      repeat (6) specs.push_back(random_spec());
      fork
        trace_run(specs);
        begin
          wait_cycles($urandom_range(300, 20));
          reg_write(REG_CTRL, 32'h9);
          clear_at = apb_cycle;
        end
      join
      trace_check($sformatf("counted mix %0d", round), specs);
      check_counters($sformatf("clear in mid-traffic %0d", round), clear_at);
    end

    // a ring reset leaves the counters
    reg_write(REG_CTRL, 32'h3);
    dring_tail = 0;
    posted.delete();
    ring_next = 0;
    check_counters("after a ring reset", clear_at);
    busy_random = 1'b0;
    @(negedge clk);
    decode_busy = 1'b0;

    // a clear in the access cycle of a record response and of a busy cycle
    b_hold = 1'b1;
    specs = '{trace_spec(0)};
    trace_run(specs);
    for (
        waited = 0; !(bresp_q.size() != 0 && cycle >= bresp_q[0].due) && waited < 2000; waited++
    ) begin
      @(posedge clk);
    end
    apb_lock.get();
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = REG_CTRL;
    pwdata  = 32'h9;
    pstrb   = 4'hF;
    b_hold  = 1'b0;
    b_force = 1'b1;
    @(negedge clk);
    penable     = 1'b1;
    b_force     = 1'b0;
    decode_busy = 1'b1;
    @(posedge clk);
    clear_at = cycle;
    error    = pslverr;
    @(negedge clk);
    psel        = 1'b0;
    penable     = 1'b0;
    decode_busy = 1'b0;
    apb_lock.put();
    if (error) fail("PSLVERR on count_clear");
    if (record_events.size() == 0 || record_events[$].cycle != clear_at) begin
      fail("test setup: the record response missed the clear's access cycle");
    end
    trace_check("record response with the clear", specs);
    check_counters("clear with a record response and a busy cycle", clear_at);
    reg_expect(REG_JOB_COUNT, 32'd1);
    reg_expect(REG_BUSY_CYCLES, 32'd1);
    reg_expect(REG_ITER_COUNT,
               (run_jobs[0].status.code == ST_DECODED) ? 32'(run_jobs[0].iters) : 0);
    set_auto(1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    errors           = 0;
    tokens_checked   = 0;
    rst_n            = 1'b0;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    paddr            = '0;
    pwdata           = '0;
    pstrb            = '0;
    s_llr_tvalid     = 1'b0;
    s_llr_tdata      = '0;
    s_llr_tid        = '0;
    s_llr_tlast      = 1'b0;
    pipe_busy        = 1'b0;
    done_in.valid    = 1'b0;
    done_in.job      = '0;
    done_trace.words = '0;
    decode_busy      = 1'b0;
    busy_random      = 1'b0;
    busy_total       = 0;
    trace_next       = 0;
    trace_writes     = 0;
    cpl_records      = 0;
    b_hold           = 1'b0;
    b_force          = 1'b0;
    w_hold           = 1'b0;
    rr_take_jobs     = 1'b1;
    beat_ready_pct   = 70;
    mem_ready_pct    = 70;
    latency_max      = 40;
    dring_tail       = 0;
    cpl_writes       = 0;
    soft_enable      = 1'b0;
    soft_reads       = 0;
    soft_writes      = 0;
    ofs_word_count   = 0;
    ofs_done_count   = 0;
    ofs_track        = 1'b0;
    auto_complete    = 1'b0;
    auto_consume     = 1'b0;
    completing       = 1'b0;
    consuming        = 1'b0;
    wait_cycles(5);
    if (pready || s_llr_tready || mem_axi.arvalid || mem_axi.awvalid || job_out.valid) begin
      fail("port active in reset");
    end
    rst_n <= 1'b1;

    test_registers();
    test_descriptors();
    test_tb_rules();
    test_sb_levels();
    test_idle_rules();
    test_matching();
    test_timer_full_queue();
    test_stored_checks();
    test_stored_matching();
    test_stored_order();
    test_completions();
    test_fetch_error();
    test_completion_error();
    test_offset_load();
    test_offset_formats();
    test_concurrent_traffic();
    test_reset_in_traffic();
    test_disabled_cring();
    test_aw_after_reset();
    test_trace_rule();
    test_traces();
    test_trace_fatal();
    test_counters();

    wait_cycles(20);
    $display("%0d job tokens checked in %0d cycles", tokens_checked, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
