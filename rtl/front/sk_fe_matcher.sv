// =============================================================================
// sk_fe_matcher.sv : job queue and stream packet matching
// =============================================================================
module sk_fe_matcher #(
    parameter  int DEPTH   = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // checked descriptors
    input  logic                       push_valid,
    input  sk_pkg::job_t               push_job,
    output logic         [COUNT_W-1:0] queue_count,

    // ring state for the stray rule
    input logic        ring_drained,
    input logic [31:0] nodata_timeout,

    // LLR stream
    input  logic                         s_llr_tvalid,
    output logic                         s_llr_tready,
    input  logic [sk_pkg::IN_DATA_W-1:0] s_llr_tdata,
    input  logic [  sk_pkg::IN_ID_W-1:0] s_llr_tid,
    input  logic                         s_llr_tlast,

    // to rate recovery
    sk_job_if.src  job_out,
    sk_beat_if.src beat_out,

    output logic stray_drained,
    output logic busy
);
  import sk_pkg::*;

  localparam int PTR_W = $clog2(DEPTH);
  localparam int TIMER_W = 32;

  typedef enum logic [1:0] {
    S_IDLE,
    S_FORWARD,
    S_DRAIN
  } state_e;

  state_e               state;

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------
  job_t                 entry  [DEPTH];
  logic   [  PTR_W-1:0] rd_ptr;
  logic   [  PTR_W-1:0] wr_ptr;
  logic   [COUNT_W-1:0] count;
  logic                 pop;
  job_t                 head;

  assign head        = entry[rd_ptr];
  assign queue_count = count;

  always_ff @(posedge clk) begin
    if (push_valid) begin
      entry[wr_ptr] <= push_job;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else begin
      if (push_valid) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      count <= count + COUNT_W'(push_valid) - COUNT_W'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Packet ID against queued jobs
  // ---------------------------------------------------------------------------
  // Only stream jobs await data. A stored job is never matched, so a stored
  // head leaves head_match low and the ingest head's match in later_match.
  logic [DEPTH-1:0] awaiting;
  logic [DEPTH-1:0] id_match;
  logic             head_match;
  logic             later_match;
  logic             queued;
  logic             stream_queued;
  logic             head_stored;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      awaiting[i] = (COUNT_W'(i) < count) && !entry[PTR_W'(rd_ptr+PTR_W'(i))].desc.stored;
      id_match[i] = awaiting[i] && entry[PTR_W'(rd_ptr+PTR_W'(i))].desc.job_id == s_llr_tid;
    end
  end

  assign queued        = count != '0;
  assign stream_queued = |awaiting;
  assign head_stored   = queued && head.desc.stored;
  assign head_match    = id_match[0];
  assign later_match   = |id_match[DEPTH-1:1];

  // ---------------------------------------------------------------------------
  // No-data timer
  // ---------------------------------------------------------------------------
  logic [TIMER_W-1:0] timer;
  logic               timer_run;
  logic               timer_expire;

  // The timer counts cycles in which the ingest head could take its packet
  // but none is presented; it restarts for every new ingest head. It also runs
  // while a packet for no queued job is held, or a full queue whose jobs all
  // wait for data would never let that packet's descriptor in.
  logic               held;

  assign held = s_llr_tvalid && !head_match && !later_match && !ring_drained;
  assign timer_run    = state == S_IDLE && stream_queued && (!s_llr_tvalid || held) && job_out.ready
      && nodata_timeout != '0;
  assign timer_expire = timer_run && (timer + 1'b1) >= nodata_timeout;

  // Handing on a stored job leaves the ingest head as it is, so the count
  // goes on. A count that expires in that cycle ends the head in the next.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer <= '0;
    end else if (pop && !head_stored) begin
      timer <= '0;
    end else if (timer_run) begin
      timer <= timer + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision at a packet start
  // ---------------------------------------------------------------------------
  logic         offer;
  status_code_e offer_code;
  logic         offer_fire;
  logic         start_forward;
  logic         start_drain;
  logic         stray_start;
  logic         head_invalid;

  assign head_invalid = head.status.code == ST_INVALID;

  always_comb begin
    offer         = 1'b0;
    offer_code    = ST_DECODED;
    start_forward = 1'b0;
    start_drain   = 1'b0;
    stray_start   = 1'b0;
    if (head_stored && state != S_FORWARD) begin
      // Stored jobs go on in job order, without a packet. A stray packet is
      // drained meanwhile, so the offer stays up through the drain.
      offer = 1'b1;
      offer_code = head_invalid ? ST_INVALID : ST_DECODED;
      stray_start = state == S_IDLE && s_llr_tvalid && stream_queued && !later_match
          && ring_drained;
    end else if (state == S_IDLE && queued) begin
      if (s_llr_tvalid) begin
        if (head_match) begin
          offer         = 1'b1;
          offer_code    = head_invalid ? ST_INVALID : ST_DECODED;
          start_forward = !head_invalid;
          start_drain   = head_invalid;
        end else if (later_match) begin
          offer      = 1'b1;
          offer_code = head_invalid ? ST_INVALID : ST_NO_DATA;
        end else if (ring_drained) begin
          stray_start = 1'b1;
        end else if (timer_expire) begin
          offer      = 1'b1;
          offer_code = head_invalid ? ST_INVALID : ST_NO_DATA;
        end
      end else if (timer_expire) begin
        offer      = 1'b1;
        offer_code = head_invalid ? ST_INVALID : ST_NO_DATA;
      end
    end
  end

  assign offer_fire = offer && job_out.ready;
  assign pop        = offer_fire;

  always_comb begin
    job_out.job             = head;
    job_out.job.status.code = offer_code;
  end
  assign job_out.valid = rst_n && offer;

  // ---------------------------------------------------------------------------
  // Packet state
  // ---------------------------------------------------------------------------
  logic beat_fire;

  assign beat_fire = s_llr_tvalid && s_llr_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
    end else begin
      case (state)
        S_IDLE: begin
          if (offer_fire && start_forward) begin
            state <= S_FORWARD;
          end else if ((offer_fire && start_drain) || stray_start) begin
            state <= S_DRAIN;
          end
        end
        S_FORWARD, S_DRAIN: begin
          if (beat_fire && s_llr_tlast) begin
            state <= S_IDLE;
          end
        end
        default: begin
          state <= S_IDLE;
        end
      endcase
    end
  end

  // Ready follows the state alone, so no stream input reaches it within a
  // cycle. A stray packet therefore gives up its first beat in the cycle
  // after the decision, also when that beat carries TLAST.
  always_comb begin
    case (state)
      S_FORWARD: s_llr_tready = rst_n && beat_out.ready;
      S_DRAIN:   s_llr_tready = rst_n;
      default:   s_llr_tready = 1'b0;
    endcase
  end

  assign beat_out.valid = rst_n && state == S_FORWARD && s_llr_tvalid;
  assign beat_out.data  = s_llr_tdata;
  assign beat_out.last  = s_llr_tlast;

  assign stray_drained  = stray_start;
  assign busy           = queued || state != S_IDLE;

endmodule
