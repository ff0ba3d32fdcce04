// =============================================================================
// sk_ofs_banks.sv : two resident offset table banks
// =============================================================================
module sk_ofs_banks
  import sk_pkg::*;
#(
    localparam int ENTRY_W = $clog2(COEF_WORDS * COEF_PER_WORD),
    localparam int SEL_W   = $clog2(COEF_PER_WORD)
) (
    input logic clk,
    input logic rst_n,

    // loader
    sk_ofs_load_if.banks load,

    // decode lock, held from decode start to decode end
    input logic lock_valid,
    input logic lock_bank,

    // bank state for decode start
    output logic [1:0] dec_valid,
    output logic [1:0] dec_pending,

    // decode read: table entry two cycles after rd_en
    input  logic               rd_en,
    input  logic               rd_bank,
    input  logic               rd_graph,
    input  logic  [ITER_W-1:0] rd_iter,
    input  logic  [EDGE_W-1:0] rd_edge,
    output coef_t              rd_coef
);

  localparam int ITER_W_OFS = $clog2(OFS_ITERS + 1);

  // ===========================================================================
  // Bank state
  // ===========================================================================
  logic [1:0] bank_valid;
  logic [1:0] bank_loading;
  logic [1:0] bank_locked;
  logic [1:0] bank_format;
  logic       grant_ok;
  logic       load_bank;
  logic       load_format;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_locked[b] = lock_valid && (lock_bank == b[0]);
    end
  end

  // one load at a time, never into the bank a decode holds
  assign grant_ok   = load.req && !(|bank_loading) && !bank_locked[load.req_bank];
  assign load.grant = grant_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_valid   <= '0;
      bank_loading <= '0;
      bank_format  <= '0;
      load_bank    <= 1'b0;
      load_format  <= 1'b0;
    end else begin
      if (grant_ok) begin
        bank_loading[load.req_bank] <= 1'b1;
        bank_valid[load.req_bank]   <= 1'b0;
        bank_format[load.req_bank]  <= 1'b0;
        load_bank                   <= load.req_bank;
        load_format                 <= load.req_format;
      end else if (load.done && bank_loading[load_bank]) begin
        bank_loading[load_bank] <= 1'b0;
        bank_valid[load_bank]   <= load.ok;
        bank_format[load_bank]  <= load.ok && load_format;
      end
    end
  end

  // a requested bank counts as loading, so a decode never starts on it
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      dec_pending[b] = bank_loading[b] || (load.req && (load.req_bank == b[0]));
    end
  end

  assign dec_valid = bank_valid;

  assign load.bank_valid = bank_valid;
  assign load.bank_format = bank_format;

  // ===========================================================================
  // Entry address
  // ===========================================================================
  // Iterations step by one during a decode, so the iteration base is kept
  // with its successor and the address needs one add of the edge id.
  logic [ITER_W_OFS-1:0] iter_clip;
  logic [ITER_W_OFS-1:0] base_iter;
  logic [ENTRY_W-1:0] base_cur;
  logic [ENTRY_W-1:0] base_next;
  logic [ENTRY_W-1:0] graph_base;
  logic [ENTRY_W-1:0] graph_edges;
  logic [ENTRY_W-1:0] base_sel;
  logic [ENTRY_W-1:0] entry_addr;

  assign iter_clip = (rd_iter > ITER_W'(OFS_ITERS)) ? ITER_W_OFS'(OFS_ITERS) : ITER_W_OFS'(rd_iter);
  assign graph_base = rd_graph ? ENTRY_W'(OFS_BG2_BASE) : '0;
  assign graph_edges = rd_graph ? ENTRY_W'(EDGES_BG2) : ENTRY_W'(EDGES_BG1);

  always_comb begin
    if (iter_clip == ITER_W_OFS'(1)) begin
      base_sel = graph_base;
    end else if (iter_clip == base_iter) begin
      base_sel = base_cur;
    end else begin
      base_sel = base_next;
    end
  end

  assign entry_addr = base_sel + ENTRY_W'(rd_edge);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_iter <= '0;
    end else if (rd_en) begin
      base_iter <= iter_clip;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      base_cur  <= base_sel;
      base_next <= base_sel + graph_edges;
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================
  logic [            1:0] ram_en;
  logic [            1:0] ram_we;
  logic [COEF_ADDR_W-1:0] ram_addr [2];
  logic [COEF_WORD_W-1:0] ram_rdata[2];
  logic [            1:0] read_sel;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      read_sel[b] = rd_en && (rd_bank == b[0]) && bank_locked[b];
      ram_we[b]   = load.wr_valid && bank_loading[b];
      ram_en[b]   = ram_we[b] || read_sel[b];
      ram_addr[b] = ram_we[b] ? load.wr_addr : COEF_ADDR_W'(entry_addr >> SEL_W);
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    sk_ram_1p #(
        .DEPTH(COEF_WORDS),
        .WIDTH(COEF_WORD_W)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[b]),
        .we   (ram_we[b]),
        .addr (ram_addr[b]),
        .wdata(load.wr_data),
        .rdata(ram_rdata[b])
    );
  end

  // ===========================================================================
  // Entry select
  // ===========================================================================
  logic [      SEL_W-1:0] word_sel;
  logic                   word_bank;
  logic [COEF_WORD_W-1:0] word;

  always_ff @(posedge clk) begin
    if (rd_en) begin
      word_sel  <= entry_addr[SEL_W-1:0];
      word_bank <= rd_bank;
    end
  end

  assign word = ram_rdata[word_bank];

  always_ff @(posedge clk) begin
    rd_coef <= word[word_sel*COEF_W+:COEF_W];
  end

endmodule
