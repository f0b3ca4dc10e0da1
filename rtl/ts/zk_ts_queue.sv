module zk_ts_queue #(
    parameter  int LAYERS       = 3,
    parameter  int PLACES       = 192,
    parameter  int PACKET_WORDS = 94,
    parameter  int WORD_W       = 16,
    parameter  int FLAG_W       = 3,
    localparam int WORDS        = PLACES * PACKET_WORDS,
    localparam int ADDR_W       = $clog2(WORDS),
    localparam int PLACE_W      = $clog2(PLACES),
    localparam int COUNT_W      = $clog2(PLACES + 1),
    localparam int PWORD_W      = $clog2(PACKET_WORDS),
    localparam int ENTRY_W      = PLACE_W + FLAG_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,

    // place taken at a packet's first byte
    input  logic              i_alloc,
    input  logic [       1:0] i_alloc_layer,
    input  logic [FLAG_W-1:0] i_alloc_flags,
    output logic              o_full,

    // word writes in packet order, second to the reads
    input  logic              i_wr_valid,
    input  logic [WORD_W-1:0] i_wr_data,
    input  logic              i_wr_last,
    input  logic [       1:0] i_wr_layer,
    output logic              o_wr_done,

    // head packet per layer
    output logic [LAYERS-1:0]             o_head_valid,
    output logic [LAYERS-1:0][FLAG_W-1:0] o_head_flags,
    input  logic [LAYERS-1:0]             i_purge,

    // reads of one layer's head packet, in order
    input  logic [LAYERS-1:0]             i_rd_issue,
    output logic [LAYERS-1:0][WORD_W-1:0] o_rd_data,
    input  logic [LAYERS-1:0]             i_exempt
);

  localparam logic [PLACE_W-1:0] LAST_PLACE = PLACE_W'(PLACES - 1);
  localparam logic [PWORD_W-1:0] LAST_WORD = PWORD_W'(PACKET_WORDS - 1);
  localparam logic [COUNT_W-1:0] POOL_COUNT = COUNT_W'(PLACES);
  localparam logic [ADDR_W-1:0] STRIDE = ADDR_W'(PACKET_WORDS);

  logic dp_rst_n;
  assign dp_rst_n = i_rst_n && i_dp_rst_n;

  function automatic logic [PLACE_W-1:0] place_inc(input logic [PLACE_W-1:0] place);
    return (place == LAST_PLACE) ? '0 : place + 1'b1;
  endfunction

  // free list and one list of places per layer, all circular
  logic [PLACE_W-1:0] free_r[PLACES];
  logic [PLACE_W-1:0] free_rd_r;
  logic [PLACE_W-1:0] free_rd_nxt;
  logic [PLACE_W-1:0] free_wr_r;
  logic [PLACE_W-1:0] free_wr_nxt;
  logic [COUNT_W-1:0] free_count_r;
  logic [COUNT_W-1:0] free_count_nxt;

  logic [ENTRY_W-1:0] list_r[LAYERS][PLACES];
  logic [PLACE_W-1:0] list_rd_r[LAYERS];
  logic [PLACE_W-1:0] list_rd_nxt[LAYERS];
  logic [PLACE_W-1:0] list_wr_r[LAYERS];
  logic [PLACE_W-1:0] list_wr_nxt[LAYERS];
  logic [COUNT_W-1:0] used_r[LAYERS];
  logic [COUNT_W-1:0] used_nxt[LAYERS];
  logic [COUNT_W-1:0] ready_r[LAYERS];
  logic [COUNT_W-1:0] ready_nxt[LAYERS];

  logic [PLACE_W-1:0] free_head;
  logic [ENTRY_W-1:0] head_entry[LAYERS];
  logic [LAYERS-1:0] push;
  logic [LAYERS-1:0] pop;
  logic [LAYERS-1:0] rd_done;
  logic [LAYERS-1:0] wr_into;
  logic [LAYERS-1:0] keep;
  logic keep_any;
  logic release_any;
  logic [PLACE_W-1:0] release_place;
  logic [PLACE_W-1:0] keep_place;
  logic rd_any;
  logic wr_do;
  logic pointer_en;
  logic [PWORD_W-1:0] rd_word_r;

  assign free_head = free_r[free_rd_r];
  assign rd_any = (i_rd_issue != '0);

  // reads have the port first
  assign wr_do = i_wr_valid && !rd_any && dp_rst_n;
  assign o_wr_done = wr_do;
  assign o_full = (free_count_r == '0);

  // heads
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      head_entry[layer]   = list_r[layer][list_rd_r[layer]];
      o_head_valid[layer] = (ready_r[layer] != '0);
      o_head_flags[layer] = head_entry[layer][ENTRY_W-1:PLACE_W];
    end
  end

  // list moves
  always_comb begin
    release_any   = 1'b0;
    release_place = '0;
    keep_any      = 1'b0;
    keep_place    = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      push[layer] = i_alloc && (int'(i_alloc_layer) == layer);
      wr_into[layer] = wr_do && i_wr_last && (int'(i_wr_layer) == layer);
      rd_done[layer] = i_rd_issue[layer] && (rd_word_r == LAST_WORD);
      pop[layer] = rd_done[layer] || i_purge[layer];
      keep[layer] = i_exempt[layer] && !rd_done[layer];
      if (pop[layer]) begin
        release_any   = 1'b1;
        release_place = head_entry[layer][PLACE_W-1:0];
      end
      if (keep[layer]) begin
        keep_any   = 1'b1;
        keep_place = head_entry[layer][PLACE_W-1:0];
      end
    end
  end

  // pointers and counts
  always_comb begin
    free_rd_nxt = i_alloc ? place_inc(free_rd_r) : free_rd_r;
    free_wr_nxt = release_any ? place_inc(free_wr_r) : free_wr_r;
    free_count_nxt = free_count_r - COUNT_W'(i_alloc) + COUNT_W'(release_any);
    for (int layer = 0; layer < LAYERS; layer++) begin
      list_rd_nxt[layer] = pop[layer] ? place_inc(list_rd_r[layer]) : list_rd_r[layer];
      list_wr_nxt[layer] = push[layer] ? place_inc(list_wr_r[layer]) : list_wr_r[layer];
      used_nxt[layer] = used_r[layer] + COUNT_W'(push[layer]) - COUNT_W'(pop[layer]);
      ready_nxt[layer] = ready_r[layer] + COUNT_W'(wr_into[layer]) - COUNT_W'(pop[layer]);
    end

    // the packet in flight keeps its place through a datapath reset, nothing else does
    if (!i_dp_rst_n) begin
      free_rd_nxt = '0;
      free_wr_nxt = keep_any ? LAST_PLACE : '0;
      free_count_nxt = keep_any ? POOL_COUNT - 1'b1 : POOL_COUNT;
      for (int layer = 0; layer < LAYERS; layer++) begin
        list_rd_nxt[layer] = list_rd_r[layer];
        list_wr_nxt[layer] = keep[layer] ? place_inc(list_rd_r[layer]) : list_rd_r[layer];
        used_nxt[layer] = COUNT_W'(keep[layer]);
        ready_nxt[layer] = COUNT_W'(keep[layer]);
      end
    end
  end

  assign pointer_en = i_alloc || release_any || wr_do || rd_any || !i_dp_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_rd_r <= '0;
      free_wr_r <= '0;
      free_count_r <= POOL_COUNT;
      for (int layer = 0; layer < LAYERS; layer++) begin
        list_rd_r[layer] <= '0;
        list_wr_r[layer] <= '0;
        used_r[layer] <= '0;
        ready_r[layer] <= '0;
      end
    end else if (pointer_en) begin
      free_rd_r <= free_rd_nxt;
      free_wr_r <= free_wr_nxt;
      free_count_r <= free_count_nxt;
      for (int layer = 0; layer < LAYERS; layer++) begin
        list_rd_r[layer] <= list_rd_nxt[layer];
        list_wr_r[layer] <= list_wr_nxt[layer];
        used_r[layer] <= used_nxt[layer];
        ready_r[layer] <= ready_nxt[layer];
      end
    end
  end

  // free list contents
  // A reset refills the list in place order. A kept place is left out by moving the last place
  // into its entry, so the list holds every other place exactly once.
  always_ff @(posedge i_clk) begin
    for (int place = 0; place < PLACES; place++) begin
      if (!i_rst_n) begin
        free_r[place] <= PLACE_W'(unsigned'(place));
      end else if (!i_dp_rst_n) begin
        free_r[place] <= (keep_any && PLACE_W'(unsigned'(place)) == keep_place) ? LAST_PLACE : PLACE_W'(unsigned'(place));
      end else if (release_any && free_wr_r == PLACE_W'(unsigned'(place))) begin
        free_r[place] <= release_place;
      end
    end
  end

  // layer lists, each entry a place and its packet flags
  always_ff @(posedge i_clk) begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (push[layer] && dp_rst_n) begin
        list_r[layer][list_wr_r[layer]] <= {i_alloc_flags, free_head};
      end
    end
  end

  // write address
  // The base of a new packet is formed the clock after its place is taken, which is before its
  // first word can be written. The last word of the packet before may still be waiting, so the
  // running address is switched to the new base only after a last word.
  logic [PLACE_W-1:0] wr_place_r;
  logic base_pending_r;
  logic [ADDR_W-1:0] wr_base_r;
  logic wr_start_r;
  logic [ADDR_W-1:0] wr_addr_r;
  logic [ADDR_W-1:0] wr_addr;

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      wr_place_r <= free_head;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      base_pending_r <= 1'b0;
    end else if (i_alloc || base_pending_r) begin
      base_pending_r <= i_alloc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (base_pending_r) begin
      wr_base_r <= ADDR_W'(wr_place_r) * STRIDE;
    end
  end

  assign wr_addr = wr_start_r ? wr_base_r : wr_addr_r;

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      wr_start_r <= 1'b1;
      wr_addr_r  <= '0;
    end else if (wr_do) begin
      wr_start_r <= i_wr_last;
      wr_addr_r  <= wr_addr + 1'b1;
    end
  end

  // read address, base of each layer's head formed the clock after the head moves
  logic [LAYERS-1:0] head_moved_r;
  logic [LAYERS-1:0] head_moved_nxt;
  logic [ADDR_W-1:0] head_base_r[LAYERS];
  logic [ADDR_W-1:0] rd_base;
  logic [ADDR_W-1:0] rd_addr;
  logic base_en;

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      head_moved_nxt[layer] = dp_rst_n && (pop[layer] || (push[layer] && used_r[layer] == '0));
    end
  end

  assign base_en = (head_moved_nxt != '0) || (head_moved_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_moved_r <= '0;
    end else if (base_en) begin
      head_moved_r <= head_moved_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (head_moved_r[layer]) begin
        head_base_r[layer] <= ADDR_W'(head_entry[layer][PLACE_W-1:0]) * STRIDE;
      end
    end
  end

  always_comb begin
    rd_base = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (i_rd_issue[layer]) begin
        rd_base = head_base_r[layer];
      end
    end
  end

  assign rd_addr = rd_base + ADDR_W'(rd_word_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_word_r <= '0;
    end else if (!i_dp_rst_n && !keep_any) begin
      rd_word_r <= '0;
    end else if (rd_any) begin
      rd_word_r <= (rd_word_r == LAST_WORD) ? '0 : rd_word_r + 1'b1;
    end
  end

  logic [WORD_W-1:0] rd_data;

  zk_spram #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   ((rd_any || wr_do) && i_rst_n),
      .i_we   (wr_do),
      .i_addr (rd_any ? rd_addr : wr_addr),
      .i_wdata(i_wr_data),
      .o_rdata(rd_data),
      .i_sleep(1'b0)
  );

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      o_rd_data[layer] = rd_data;
    end
  end

`ifndef SYNTHESIS
  // place ownership, kept for checking only
  logic [ PLACES-1:0] owned_r;
  logic [PLACE_W-1:0] wr_owner_r;
  logic [COUNT_W+1:0] used_total;

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      owned_r <= '0;
      if (i_rst_n && keep_any) begin
        owned_r[keep_place] <= 1'b1;
      end
    end else begin
      if (release_any) begin
        owned_r[release_place] <= 1'b0;
      end
      if (i_alloc) begin
        owned_r[free_head] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_do && wr_start_r) begin
      wr_owner_r <= wr_place_r;
    end
  end

  function automatic logic [PLACE_W-1:0] rd_addr_place();
    logic [PLACE_W-1:0] place;
    place = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (i_rd_issue[layer]) begin
        place = head_entry[layer][PLACE_W-1:0];
      end
    end
    return place;
  endfunction

  always_comb begin
    used_total = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      used_total = used_total + (COUNT_W + 2)'(used_r[layer]);
    end
  end

  a_free_plus_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (used_total + (COUNT_W + 2)'(free_count_r)) == (COUNT_W + 2)'(POOL_COUNT));
  a_owned_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(owned_r) == int'(used_total));
  a_alloc_free_place :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      i_alloc |-> (!o_full && !owned_r[free_head]));
  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) release_any |-> owned_r[release_place]);
  a_one_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pop));
  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_rd_issue));
  a_one_exempt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_exempt));
  a_alloc_layer_built :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) i_alloc |-> (int'(i_alloc_layer) < LAYERS));
  a_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_any |-> ((i_rd_issue & o_head_valid) != '0) && owned_r[rd_addr_place()]);
  a_read_at_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rd_any && rd_word_r == '0) |-> (rd_addr == ADDR_W'(rd_addr_place()) * STRIDE));
  a_purge_whole :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (i_purge != '0) |-> (((i_purge & o_head_valid) != '0) && rd_word_r == '0 && !rd_any));
  a_write_owned :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (wr_do && !wr_start_r) |-> owned_r[wr_owner_r]);
  a_write_at_base :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (wr_do && wr_start_r) |-> (!base_pending_r && owned_r[wr_place_r]));


  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer_check
    a_ready_in_used :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r[layer] <= used_r[layer]);
  end
`endif

endmodule
