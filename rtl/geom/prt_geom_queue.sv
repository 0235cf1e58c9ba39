// =============================================================================
// prt_geom_queue.sv : scatterer record queue on a single-port RAM
// =============================================================================

module prt_geom_queue #(
    parameter int WIDTH   = 100,
    parameter int DEPTH   = 64,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_push_valid,
    input logic [WIDTH-1:0] i_push_data,

    output logic             o_pop_valid,
    input  logic             i_pop_ready,
    output logic [WIDTH-1:0] o_pop_data,

    output logic [COUNT_W-1:0] o_count
);

  // ===========================================================================
  // Geometry
  // ===========================================================================

  // The RAM holds pairs of records and is written and read in alternate
  // clocks, so one push and one pop per clock fit through its single port.
  // Eight head entries cover the read latency and the wait for a read slot.
  localparam int PAIR = 2;
  localparam int PAIR_DEPTH = DEPTH / PAIR;
  localparam int PAIR_W = PAIR * WIDTH;
  localparam int PAIR_PTR_W = $clog2(PAIR_DEPTH);
  localparam int PAIR_COUNT_W = $clog2(PAIR_DEPTH + 1);

  // Pair bits beyond one macro word are held in a RAM small enough for flops,
  // so that a few bits do not take a macro of their own
  localparam int MACRO_WORD_W = 256;
  localparam int MAIN_W = (PAIR_W > MACRO_WORD_W) ? MACRO_WORD_W : PAIR_W;
  localparam int SPILL_W = PAIR_W - MAIN_W;

  localparam int HEAD_DEPTH = 8;
  localparam int HEAD_PTR_W = $clog2(HEAD_DEPTH);
  localparam int HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);

  localparam int STAGE_DEPTH = 4;
  localparam int STAGE_PTR_W = $clog2(STAGE_DEPTH);
  localparam int STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);

  // ===========================================================================
  // State
  // ===========================================================================

  logic [      COUNT_W-1:0] count_r;
  logic                     read_slot_r;
  logic                     inflight_r;

  logic [        WIDTH-1:0] head_mem_r     [ HEAD_DEPTH];
  logic [   HEAD_PTR_W-1:0] head_rd_ptr_r;
  logic [   HEAD_PTR_W-1:0] head_wr_ptr_r;
  logic [ HEAD_COUNT_W-1:0] head_count_r;
  logic [ HEAD_COUNT_W-1:0] head_room;

  logic [        WIDTH-1:0] stage_mem_r    [STAGE_DEPTH];
  logic [  STAGE_PTR_W-1:0] stage_rd_ptr_r;
  logic [  STAGE_PTR_W-1:0] stage_wr_ptr_r;
  logic [STAGE_COUNT_W-1:0] stage_count_r;

  logic [   PAIR_PTR_W-1:0] pair_rd_ptr_r;
  logic [   PAIR_PTR_W-1:0] pair_wr_ptr_r;
  logic [ PAIR_COUNT_W-1:0] pair_count_r;

  logic [       PAIR_W-1:0] ram_wdata;
  logic [       PAIR_W-1:0] ram_rdata;

  logic                     push;
  logic                     pop;
  logic                     ram_idle;
  logic                     bypass;
  logic                     move;
  logic [STAGE_COUNT_W-1:0] move_count;
  logic                     ram_write;
  logic                     ram_read;
  logic [ HEAD_COUNT_W-1:0] head_add;
  logic [STAGE_COUNT_W-1:0] stage_take;

  // ===========================================================================
  // Flow decisions
  // ===========================================================================

  assign push = i_push_valid;
  assign pop = o_pop_valid && i_pop_ready;

  assign head_room = HEAD_COUNT_W'(HEAD_DEPTH) - head_count_r;
  assign ram_idle = (pair_count_r == '0) && !inflight_r;

  // Straight into the head while nothing older waits behind it
  assign bypass = push && ram_idle && (stage_count_r == '0) && (head_room != '0);

  assign move = ram_idle && (stage_count_r != '0) && (head_room >= HEAD_COUNT_W'(PAIR));
  assign move_count = (stage_count_r >= STAGE_COUNT_W'(PAIR)) ? STAGE_COUNT_W'(PAIR) : stage_count_r;

  assign ram_write = !read_slot_r && !move && (stage_count_r >= STAGE_COUNT_W'(PAIR));
  assign ram_read = read_slot_r && (pair_count_r != '0) && (head_room >= HEAD_COUNT_W'(PAIR));

  always_comb begin
    head_add = '0;
    if (inflight_r) begin
      head_add = HEAD_COUNT_W'(PAIR);
    end else if (move) begin
      head_add = HEAD_COUNT_W'(move_count);
    end else if (bypass) begin
      head_add = HEAD_COUNT_W'(1);
    end
  end

  always_comb begin
    stage_take = '0;
    if (move) begin
      stage_take = move_count;
    end else if (ram_write) begin
      stage_take = STAGE_COUNT_W'(PAIR);
    end
  end

  // ===========================================================================
  // Counters and pointers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      read_slot_r <= 1'b0;
      inflight_r <= 1'b0;
      head_rd_ptr_r <= '0;
      head_wr_ptr_r <= '0;
      head_count_r <= '0;
      stage_rd_ptr_r <= '0;
      stage_wr_ptr_r <= '0;
      stage_count_r <= '0;
      pair_rd_ptr_r <= '0;
      pair_wr_ptr_r <= '0;
      pair_count_r <= '0;
    end else begin
      read_slot_r <= !read_slot_r;
      inflight_r  <= ram_read;

      if (push && !pop) begin
        count_r <= count_r + 1'b1;
      end else if (!push && pop) begin
        count_r <= count_r - 1'b1;
      end

      head_wr_ptr_r  <= head_wr_ptr_r + HEAD_PTR_W'(head_add);
      head_rd_ptr_r  <= head_rd_ptr_r + HEAD_PTR_W'(pop);
      head_count_r   <= head_count_r + head_add - HEAD_COUNT_W'(pop);

      stage_wr_ptr_r <= stage_wr_ptr_r + STAGE_PTR_W'(push && !bypass);
      stage_rd_ptr_r <= stage_rd_ptr_r + STAGE_PTR_W'(stage_take);
      stage_count_r  <= stage_count_r + STAGE_COUNT_W'(push && !bypass) - stage_take;

      pair_wr_ptr_r  <= pair_wr_ptr_r + PAIR_PTR_W'(ram_write);
      pair_rd_ptr_r  <= pair_rd_ptr_r + PAIR_PTR_W'(ram_read);
      if (ram_write && !ram_read) begin
        pair_count_r <= pair_count_r + 1'b1;
      end else if (!ram_write && ram_read) begin
        pair_count_r <= pair_count_r - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Head and staging entries
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (inflight_r) begin
      for (int k = 0; k < PAIR; k++) begin
        head_mem_r[head_wr_ptr_r+HEAD_PTR_W'(k)] <= ram_rdata[k*WIDTH+:WIDTH];
      end
    end else if (move) begin
      for (int k = 0; k < PAIR; k++) begin
        if (STAGE_COUNT_W'(k) < move_count) begin
          head_mem_r[head_wr_ptr_r+HEAD_PTR_W'(k)] <= stage_mem_r[stage_rd_ptr_r+STAGE_PTR_W'(k)];
        end
      end
    end else if (bypass) begin
      head_mem_r[head_wr_ptr_r] <= i_push_data;
    end

    if (push && !bypass) begin
      stage_mem_r[stage_wr_ptr_r] <= i_push_data;
    end
  end

  assign o_pop_valid = (count_r != '0);
  assign o_pop_data  = head_mem_r[head_rd_ptr_r];
  assign o_count     = count_r;

  // ===========================================================================
  // Pair RAM
  // ===========================================================================

  // The older record of a pair sits in the low half
  assign ram_wdata   = {stage_mem_r[stage_rd_ptr_r+STAGE_PTR_W'(1)], stage_mem_r[stage_rd_ptr_r]};

  prt_ram_sp #(
      .DEPTH(PAIR_DEPTH),
      .WIDTH(MAIN_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_write || ram_read),
      .i_we   (ram_write),
      .i_addr (ram_write ? pair_wr_ptr_r : pair_rd_ptr_r),
      .i_wdata(ram_wdata[MAIN_W-1:0]),
      .o_rdata(ram_rdata[MAIN_W-1:0])
  );

  if (SPILL_W > 0) begin : g_spill
    prt_ram_sp #(
        .DEPTH(PAIR_DEPTH),
        .WIDTH(SPILL_W)
    ) u_spill (
        .i_clk  (i_clk),
        .i_en   (ram_write || ram_read),
        .i_we   (ram_write),
        .i_addr (ram_write ? pair_wr_ptr_r : pair_rd_ptr_r),
        .i_wdata(ram_wdata[PAIR_W-1:MAIN_W]),
        .o_rdata(ram_rdata[PAIR_W-1:MAIN_W])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (count_r < COUNT_W'(DEPTH)));

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_ready |-> o_pop_valid);

  a_head_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop_valid |-> (head_count_r != '0));

  a_head_bound :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    int'(head_count_r) + int'(head_add) <= HEAD_DEPTH
  );

  a_stage_bound :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    int'(stage_count_r) + int'(push && !bypass) - int'(stage_take) <= STAGE_DEPTH
  );

  a_pair_bound :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    pair_count_r <= PAIR_COUNT_W'(PAIR_DEPTH)
  );

  a_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ram_write && ram_read));

  a_count_sum :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    int'(count_r) == int'(head_count_r) + int'(stage_count_r)
                    + PAIR * (int'(pair_count_r) + int'(inflight_r))
  );
`endif

endmodule
