// Interference take and output order properties

module imf_ifm_order_props
  import imf_ifm_pkg::*;
#(
    parameter int unsigned Slots  = DelaySets,
    parameter int unsigned Depth  = QueueDepth,
    parameter int unsigned Period = SetPeriod
) (
    input logic                                                       clk_i,
    input logic                                                       rst_ni,
    input logic                                                       rx_valid_i,
    input logic                                                       rx_first_i,
    input logic                                                       rx_last_i,
    input logic                                                       overrun_o,
    input logic                                                       framing_o,
    input imf_ifm_status_t                                            status_o,
    input imf_ifm_op_t                                                op_o,
    input logic                                                       take,
    input logic                                                       open_q,
    input logic                                                       refused_q,
    input logic                                                       last_closed_q,
    input logic            [  $clog2(Slots)-1:0]                      wr_ptr_q,
    input logic            [  $clog2(Slots)-1:0]                      rd_ptr_q,
    input logic            [ $clog2(Period)-1:0]                      take_gap_q,
    input logic            [ $clog2(Period)-1:0]                      tick_gap_q,
    input logic            [        WinLenW-1:0]                      win_len_q,
    input logic            [  $clog2(Depth)-1:0]                      head_q,
    input logic            [  $clog2(Depth)-1:0]                      tail_q,
    input logic            [$clog2(Depth+1)-1:0]                      count_q,
    input logic            [          Depth-1:0][        WinLenW-1:0] queue_len_q,
    input logic            [          Depth-1:0][$clog2(Slots+1)-1:0] queue_ticks_q,
    input logic                                                       wr_pend_q,
    input logic            [  $clog2(Slots)-1:0]                      set_slot_q,
    input logic                                                       ram_req_o,
    input logic                                                       ram_we_o,
    input logic            [  $clog2(Slots)-1:0]                      ram_addr_o
);

  localparam int unsigned IndexW = $clog2(Slots);
  localparam int unsigned RemW = $clog2(Slots + 1);
  localparam int unsigned LenW = $clog2(Slots + 2);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned WaitW = $clog2(Period + 1);
  localparam int unsigned FillW = $clog2(Slots + 1) + 1;
  localparam logic [LenW-1:0] LenFull = LenW'(Slots);
  localparam logic [LenW-1:0] LenOver = LenW'(Slots + 1);
  localparam logic [WaitW-1:0] WaitFull = WaitW'(Period);
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned GapW = $clog2(Period);

  // Waiting window of the model, oldest first
  typedef struct packed {
    logic [RemW-1:0]  rem;
    logic             zero;
    logic [WaitW-1:0] hold;
  } entry_t;

  // Model state
  logic [WaitW-1:0] since_take_q;
  logic [WaitW-1:0] since_tick_q;
  logic open_m_q;
  logic refused_m_q;
  logic [LenW-1:0] len_q;
  entry_t [Depth-1:0] wait_q;
  logic [CountW-1:0] held_q;
  logic [IndexW-1:0] wslot_q;
  logic [IndexW-1:0] rslot_q;

  // Model decisions at this edge
  logic arrived;
  logic early;
  logic framing_close;
  entry_t closing;
  entry_t head;
  logic has_head;
  logic tick;
  logic tick_last;
  logic [CountW:0] waiting;
  logic refuse;
  logic take_m;
  logic take_first;
  logic take_close;
  logic take_out;
  logic out;
  logic out_first;
  logic framing_event;
  logic overrun_event;
  logic [LenW-1:0] len_next;
  logic [LenW-1:0] len_after;
  entry_t [Depth:0] list;
  entry_t [Depth:0] list_next;
  logic [CountW:0] list_count;
  logic [CountW:0] next_count;
  logic open_d;
  logic refused_d;

  // Model results one edge later
  logic out_q;
  logic out_first_q;
  logic out_last_q;
  logic [IndexW-1:0] out_slot_q;
  logic overrun_m_q;
  logic framing_m_q;

  // Tagged set
  logic pick;
  logic tag_q;
  logic [FillW-1:0] ahead_q;
  logic [FillW-1:0] fill_q;
  logic tag_first_q;
  logic tag_last_q;
  logic tag_open_q;
  logic [IndexW-1:0] tag_slot_q;
  logic [RemW-1:0] tag_after_q;
  logic tag_due_q;
  logic tag_start;
  logic tag_leaves;

  // Delay line shadow
  logic [Slots-1:0] unread_q;
  logic [FillW-1:0] stored_q;
  logic take_prev_q;
  logic write;
  logic read;
  logic pend;
  logic [IndexW-1:0] read_next;
  logic unread_tied;

  // Lemma terms
  logic [Depth:0][FillW-1:0] prefix;
  logic [FillW-1:0] line;
  logic [FillW-1:0] behind;
  logic tag_placed;
  logic queue_tied;
  logic holds_tied;

  function automatic logic [RemW-1:0] capped(logic [LenW-1:0] length);
    return (length > LenFull) ? RemW'(Slots) : RemW'(length);
  endfunction

  // Judge the input set
  assign arrived       = rx_valid_i && (since_take_q == WaitFull);
  assign early         = rx_valid_i && !arrived;
  assign framing_close = arrived && rx_first_i && open_m_q;

  // List the waiting windows, with one closed by framing at this edge
  always_comb begin
    closing      = '0;
    closing.rem  = capped(len_q);
    closing.zero = (len_q <= LenFull);
    list         = '0;
    for (int i = 0; i < Depth; i++) begin
      if (CountW'(i) < held_q) begin
        list[i] = wait_q[i];
      end
    end
    if (framing_close) begin
      list[held_q] = closing;
    end
    list_count = (CountW + 1)'(held_q) + (CountW + 1)'(framing_close);
  end

  // Tick the oldest ready window
  assign head          = list[0];
  assign has_head      = (list_count != '0);
  assign tick          = has_head && (head.hold == '0) && (since_tick_q == WaitFull);
  assign tick_last     = tick && (head.rem == RemW'(1));

  // Refuse a window while the queue is full
  assign waiting       = list_count - (CountW + 1)'(tick_last);
  assign refuse        = arrived && rx_first_i && (waiting >= (CountW + 1)'(Depth));

  // Take the set
  assign take_m        = arrived && (rx_first_i ? !refuse : open_m_q);
  assign take_first    = take_m && rx_first_i;
  assign take_close    = take_m && rx_last_i;
  assign take_out      = take_m && !rx_first_i && (len_q >= LenFull);
  assign out           = tick || take_out;
  assign out_first     = tick ? head.zero : (len_q == LenFull);
  assign framing_event = framing_close || (arrived && !rx_first_i && !open_m_q && !refused_m_q);
  assign overrun_event = early || refuse;

  // Count the sets of the open window up to one past the line
  assign len_next      = (len_q == LenOver) ? LenOver : len_q + LenW'(1);
  assign len_after     = rx_first_i ? LenW'(1) : len_next;

  // Step the waiting list
  always_comb begin
    list_next  = list;
    next_count = list_count;
    for (int i = 0; i <= Depth; i++) begin
      if (list_next[i].hold != '0) begin
        list_next[i].hold = list_next[i].hold - WaitW'(1);
      end
    end
    if (tick) begin
      list_next[0].rem  = head.rem - RemW'(1);
      list_next[0].zero = 1'b0;
    end
    if (tick_last) begin
      for (int i = 0; i < Depth; i++) begin
        list_next[i] = list_next[i+1];
      end
      list_next[Depth] = '0;
      next_count       = list_count - (CountW + 1)'(1);
    end
    if (take_close) begin
      list_next[next_count].rem  = capped(len_after);
      list_next[next_count].zero = (len_after <= LenFull);
      list_next[next_count].hold = WaitW'(Period - 1);
      next_count                 = next_count + (CountW + 1)'(1);
    end
  end

  // Follow the window
  always_comb begin
    open_d    = open_m_q;
    refused_d = refused_m_q;
    if (refuse) begin
      open_d    = 1'b0;
      refused_d = !rx_last_i;
    end else if (take_first) begin
      open_d    = !rx_last_i;
      refused_d = 1'b0;
    end else if (take_close) begin
      open_d = 1'b0;
    end else if (arrived && rx_last_i && refused_m_q) begin
      refused_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_take_q <= WaitFull;
      since_tick_q <= WaitFull;
      open_m_q     <= 1'b0;
      refused_m_q  <= 1'b0;
      len_q        <= '0;
      wait_q       <= '0;
      held_q       <= '0;
      wslot_q      <= '0;
      rslot_q      <= '0;
    end else begin
      since_take_q <= take_m ? WaitW'(1) : since_take_q + WaitW'(since_take_q != WaitFull);
      since_tick_q <= tick ? WaitW'(1) : since_tick_q + WaitW'(since_tick_q != WaitFull);
      open_m_q     <= open_d;
      refused_m_q  <= refused_d;
      if (take_m) begin
        len_q   <= len_after;
        wslot_q <= wslot_q + IndexW'(1);
      end
      for (int i = 0; i < Depth; i++) begin
        wait_q[i] <= list_next[i];
      end
      held_q <= CountW'(next_count);
      if (out) begin
        rslot_q <= rslot_q + IndexW'(1);
      end
    end
  end

  // Keep the decisions for the next edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q       <= 1'b0;
      out_first_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_slot_q  <= '0;
      overrun_m_q <= 1'b0;
      framing_m_q <= 1'b0;
    end else begin
      out_q       <= out;
      out_first_q <= out && out_first;
      out_last_q  <= tick_last;
      out_slot_q  <= out ? rslot_q : '0;
      overrun_m_q <= overrun_event;
      framing_m_q <= framing_event;
    end
  end

  // Pick one taken set and follow it out of the line
  // The proof leaves the pick free, so any taken set can be the one followed.
  // A simulation follows the next set taken while none is followed.
`ifdef FORMAL
  (* anyseq *) logic pick_free;
  assign pick = pick_free;
`else
  assign pick = 1'b1;
`endif

  assign tag_start  = take && pick && !tag_q;
  assign tag_leaves = tag_q && op_o.valid && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q      <= '0;
      tag_q       <= 1'b0;
      ahead_q     <= '0;
      tag_first_q <= 1'b0;
      tag_last_q  <= 1'b0;
      tag_open_q  <= 1'b0;
      tag_slot_q  <= '0;
      tag_after_q <= '0;
      tag_due_q   <= 1'b0;
    end else begin
      fill_q    <= fill_q + FillW'(take) - FillW'(op_o.valid);
      tag_due_q <= 1'b0;
      if (tag_start) begin
        tag_q       <= 1'b1;
        ahead_q     <= fill_q - FillW'(op_o.valid);
        tag_first_q <= rx_first_i;
        tag_last_q  <= 1'b1;
        tag_open_q  <= !rx_last_i;
        tag_slot_q  <= wslot_q;
        tag_after_q <= '0;
      end else if (tag_q) begin
        if (op_o.valid) begin
          ahead_q <= ahead_q - FillW'(1);
        end
        if (tag_leaves) begin
          tag_q <= 1'b0;
        end
        if (tag_open_q && framing_close) begin
          tag_open_q <= 1'b0;
        end else if (tag_open_q && take) begin
          tag_open_q  <= !rx_last_i;
          tag_last_q  <= 1'b0;
          tag_after_q <= tag_after_q + RemW'(1);
          tag_due_q   <= (tag_after_q == RemW'(Slots - 1));
        end
      end
    end
  end

  // Mark each slot of the line from its write until its read
  assign write = ram_req_o && ram_we_o;
  assign read  = ram_req_o && !ram_we_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unread_q    <= '0;
      stored_q    <= '0;
      take_prev_q <= 1'b0;
    end else begin
      take_prev_q <= take;
      if (write) begin
        unread_q[ram_addr_o] <= 1'b1;
        stored_q             <= stored_q + FillW'(1);
      end else if (read) begin
        unread_q[ram_addr_o] <= 1'b0;
        stored_q             <= stored_q - FillW'(1);
      end
    end
  end

  // Write a word only after its previous set has been read
  LineWriteAfterRead_A :
  assert property (@(posedge clk_i) !rst_ni || !write || !unread_q[ram_addr_o]);

  // Read only a word written since reset and not yet read
  LineReadWritten_A :
  assert property (@(posedge clk_i) !rst_ni || !read || unread_q[ram_addr_o]);

  // Read the slot of each output request in the clock it leaves
  LineReadAtOutput_A :
  assert property (@(posedge clk_i)
      !rst_ni || (read == op_o.valid && (!read || ram_addr_o == IndexW'(op_o.slot))));

  // Judge every set as the rules say
  OrderTake_A :
  assert property (@(posedge clk_i) !rst_ni || take == take_m);
  OrderOverrun_A :
  assert property (@(posedge clk_i) !rst_ni || overrun_o == overrun_m_q);
  OrderFraming_A :
  assert property (@(posedge clk_i) !rst_ni || framing_o == framing_m_q);
  OrderStatus_A :
  assert property (@(posedge clk_i)
      !rst_ni || (status_o.open == open_m_q && status_o.refused == refused_m_q &&
                  status_o.queue == QueueCountW'(held_q)));

  // Send each set out one edge after its take or drain tick
  OrderOutput_A :
  assert property (@(posedge clk_i)
      !rst_ni || (op_o.valid == out_q && op_o.first == out_first_q && op_o.last == out_last_q &&
                  op_o.slot == SlotW'(out_slot_q)));

  // Restate the output offset as sequences for simulation
`ifndef FORMAL
  OrderTakeOutNext_S :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_out |=> op_o.valid && !op_o.last);
  OrderTickNext_S :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick |=> op_o.valid && op_o.last == $past(
      tick_last
  ));
  OrderNoOutputNext_S :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !out |=> !op_o.valid);
`endif

  // Send the followed set out after the sets ahead of it, with its marks
  OrderTagSlot_A :
  assert property (@(posedge clk_i) !rst_ni || !tag_leaves || op_o.slot == SlotW'(tag_slot_q));
  OrderTagFirst_A :
  assert property (@(posedge clk_i) !rst_ni || !tag_leaves || op_o.first == tag_first_q);
  OrderTagLast_A :
  assert property (@(posedge clk_i)
      !rst_ni || !tag_leaves || op_o.last == (tag_last_q && !tag_open_q));
  OrderTagAhead_A :
  assert property (@(posedge clk_i) !rst_ni || !tag_q || ahead_q <= FillW'(Slots));
  OrderTagByTake_A :
  assert property (@(posedge clk_i) !rst_ni || !tag_due_q || tag_leaves);
  OrderLineFill_A :
  assert property (@(posedge clk_i) !rst_ni || fill_q <= FillW'(Slots) + FillW'(op_o.valid));

  // Tie the controller to the model, so that the induction closes
  OrderOpenLemma_A :
  assert property (@(posedge clk_i) !rst_ni || (open_q == open_m_q && refused_q == refused_m_q));
  OrderPointerLemma_A :
  assert property (@(posedge clk_i) !rst_ni || (wr_ptr_q == wslot_q && rd_ptr_q == rslot_q));

  // Sum the sets in the line, window by window
  always_comb begin
    prefix[0] = '0;
    for (int i = 0; i < Depth; i++) begin
      prefix[i+1] = prefix[i] + ((CountW'(i) < held_q) ? FillW'(wait_q[i].rem) : '0);
    end
    line   = prefix[Depth] + (open_m_q ? FillW'(capped(len_q)) : '0);
    behind = ahead_q - FillW'(op_o.valid);
  end

  // Place the followed set in its window
  always_comb begin
    tag_placed = 1'b0;
    if (tag_open_q) begin
      tag_placed = open_m_q && (tag_after_q < RemW'(Slots)) && (LenW'(tag_after_q) < len_q)
                   && (behind == prefix[Depth] + FillW'(capped(len_q)) - FillW'(1) -
          FillW'(tag_after_q)) && (tag_first_q == (len_q == LenW'(tag_after_q) + LenW'(1))) &&
          (tag_last_q == (tag_after_q == '0));
    end else begin
      for (int j = 0; j < Depth; j++) begin
        if ((CountW'(j) < held_q) && (behind >= prefix[j]) && (behind < prefix[j+1])) begin
          tag_placed = (tag_first_q == ((behind == prefix[j]) && wait_q[j].zero))
                       && (tag_last_q == (behind == prefix[j+1] - FillW'(1)));
        end
      end
    end
  end

  // Compare the queue entries and their ready times
  always_comb begin
    queue_tied = (count_q == CountW'(held_q)) && (tail_q == head_q + PtrW'(held_q))
                 && (held_q <= CountW'(Depth)) && (!open_m_q || held_q < CountW'(Depth));
    holds_tied = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      if (CountW'(i) < held_q) begin
        queue_tied = queue_tied
                     && (queue_ticks_q[PtrW'(head_q+PtrW'(i))] == wait_q[i].rem)
                     && (wait_q[i].rem != '0) && (wait_q[i].rem <= RemW'(Slots))
                     && (WinLenW'(wait_q[i].rem) <= queue_len_q[PtrW'(head_q+PtrW'(i))])
                     && (wait_q[i].zero == (queue_len_q[PtrW'(head_q+PtrW'(i))]
                                            == WinLenW'(queue_ticks_q[PtrW'(head_q+PtrW'(i))])));
        holds_tied = holds_tied && (wait_q[i].hold ==
                     ((CountW'(i + 1) == held_q && last_closed_q && since_take_q != WaitFull) ?
                      WaitFull - since_take_q : '0));
      end
    end
    holds_tied = holds_tied && (!last_closed_q || since_take_q == WaitFull || held_q != '0)
                 && !(open_m_q && last_closed_q);
  end

  OrderGapLemma_A :
  assert property (@(posedge clk_i)
      !rst_ni || (take_gap_q == ((since_take_q == WaitFull) ? '0 : GapW'(WaitFull - since_take_q)) &&
                  tick_gap_q == ((since_tick_q == WaitFull) ? '0 : GapW'(WaitFull - since_tick_q))));
  OrderLengthLemma_A :
  assert property (@(posedge clk_i)
      !rst_ni || (len_q == ((win_len_q > WinLenW'(Slots)) ? LenOver : LenW'(win_len_q)) &&
                  (!open_m_q || len_q != '0)));
  OrderQueueLemma_A :
  assert property (@(posedge clk_i) !rst_ni || (queue_tied && holds_tied));
  OrderLineLemma_A :
  assert property (@(posedge clk_i)
      !rst_ni || (line <= FillW'(Slots) && fill_q == line + FillW'(op_o.valid) &&
                  wslot_q == rslot_q + IndexW'(line) &&
                  (line != FillW'(Slots) || since_tick_q >= since_take_q)));
  OrderTagLemma_A :
  assert property (@(posedge clk_i)
      !rst_ni || !tag_q || tag_leaves || (tag_placed && tag_slot_q == rslot_q + IndexW'(behind)));

  // Tie the shadow to the read and write positions
  always_comb begin
    pend = take_prev_q || wr_pend_q;
    read_next = rslot_q - IndexW'(op_o.valid);
    unread_tied = (stored_q == line + FillW'(op_o.valid) - FillW'(pend))
                  && !(take_prev_q && wr_pend_q) && (!pend || set_slot_q == wslot_q - IndexW'(1));
    for (int k = 0; k < Slots; k++) begin
      unread_tied = unread_tied
                    && (unread_q[k] == (FillW'(IndexW'(IndexW'(k) - read_next)) < stored_q));
    end
  end

  LineShadowLemma_A :
  assert property (@(posedge clk_i) !rst_ni || unread_tied);

endmodule
