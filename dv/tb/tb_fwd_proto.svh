// Protocol errors sent by a neighbor in mid-traffic, tests of tb_fwd

// registers
localparam bit [11:0] PE_REG_IRQ_STATUS = 12'h080;
localparam bit [11:0] PE_REG_IRQ_ENABLE = 12'h084;
localparam bit [11:0] PE_REG_ERRLOG_CODE = 12'h08C;
localparam bit [11:0] PE_REG_ERRLOG_DETAIL = 12'h090;
localparam bit [31:0] PE_LOG_VALID = 32'h8000_0000;
localparam bit [31:0] PE_IRQ_ALL = 32'h0000_3FFF;
localparam int PE_IRQ_PROTO = 4;  // protocol error of port A, port B at the next bit

// log codes
localparam bit [7:0] PE_LOG_ACK = 8'h07;
localparam bit [7:0] PE_LOG_CREDIT = 8'h08;
localparam bit [7:0] PE_LOG_NOP_BEHIND = 8'h0E;

// per-hop counters read by these tests
localparam int PE_CNT_NAK_RCVD = 4;
localparam int PE_CNT_REPLAYS = 5;
localparam int PE_CNT_EB_ERR = 14;
localparam int PE_WATCHED = 11;
localparam int PE_WATCHED_INDEX[PE_WATCHED] = '{
    CNT_CRC_FAIL,
    CNT_UNCORRECTABLE,
    CNT_NAK_SENT,
    PE_CNT_NAK_RCVD,
    PE_CNT_REPLAYS,
    CNT_TIMEOUTS,
    CNT_RETRAINS,
    CNT_DUPLICATES,
    CNT_PROTO_ERR,
    PE_CNT_EB_ERR,
    CNT_DROPPED
};

// waits in cycles
localparam int PE_SETTLE = 600;
localparam int PE_HOLD = 1500;
localparam int PE_WAIT_MAX = 30000;
localparam int PE_MOVED = 16;

// what a case starts from
longint pe_delivered[2];
longint pe_naks[2];
longint pe_timeouts[2];
int pe_errors[2];
int pe_faults;
longint pe_since;

// protocol error tests
class proto_tests;
  static function automatic bit pe_waited_too_long();
    return cycles - pe_since > PE_WAIT_MAX;
  endfunction

  static function automatic longint pe_delivered_from(input int port);
    longint total;
    total = 0;
    for (int s = 0; s < NUM_STACKS; s++) total += sb.delivered[port][s];
    return total;
  endfunction

  static function automatic bit pe_moved(input int port);
    return pe_delivered_from(port) >= pe_delivered[port] + PE_MOVED;
  endfunction

  static function automatic bit pe_replayed(input tb_nbr_link link, input longint seq);
    return link.arrivals.exists(seq) && link.arrivals[seq] >= 2;
  endfunction

  // every credit of the stack used, with more of its flits on the way
  static function automatic bit pe_credit_used(input int port, input int stack);
    return links[port].committed[stack] == links[port].granted[stack] &&
        links[port].credit_wire[stack] == links[port].granted[stack] &&
        sb.outstanding(1 - port, stack) >= 4;
  endfunction

  // empty log, no status bit, counters read to zero
  static task automatic pe_start(input int port, input string name);
    bit [31:0] word;
    $display("%0t case %s at port %s", $realtime, name, port_name(port));
    apb_write(PE_REG_ERRLOG_CODE, PE_LOG_VALID);
    apb_write(PE_REG_IRQ_STATUS, PE_IRQ_ALL);
    for (int p = 0; p < 2; p++)
      for (int i = 0; i < PE_WATCHED; i++) read_counter(p, PE_WATCHED_INDEX[i], word);
    apb_read(PE_REG_ERRLOG_CODE, word);
    check(word == 0, $sformatf("%s: ERRLOG_CODE 0x%08h after clearing", name, word));
    apb_read(PE_REG_ERRLOG_DETAIL, word);
    check(word == 0, $sformatf("%s: ERRLOG_DETAIL 0x%08h after clearing", name, word));
    apb_read(PE_REG_IRQ_STATUS, word);
    check(word == 0, $sformatf("%s: IRQ_STATUS 0x%04h after clearing", name, word));
    check(!irq, $sformatf("%s: irq high after clearing", name));
    for (int p = 0; p < 2; p++) begin
      pe_delivered[p] = pe_delivered_from(p);
      pe_naks[p] = links[p].naks_received;
      pe_timeouts[p] = links[p].timeouts;
      pe_errors[p] = links[p].errors;
    end
    pe_faults = links[port].fault_header.size();
    pe_since  = cycles;
  endtask

  static task automatic pe_wait_faults(input int port, input int count, input string name);
    while (links[port].fault_header.size() < pe_faults + count && !pe_waited_too_long())
      @(posedge clk);
    check(links[port].fault_header.size() == pe_faults + count, $sformatf(
          "%s: neighbor %s sent %0d of %0d faults",
          name,
          port_name(
              port
          ),
          links[port].fault_header.size() - pe_faults,
          count
          ));
    for (int k = 0; k < count && pe_faults + k < links[port].fault_header.size(); k++)
      $display(
          "%0t neighbor %s sent header 0x%08h with a fault in slot %0d",
          $realtime,
          port_name(
              port
          ),
          links[port].fault_header[pe_faults+k],
          links[port].fault_slot[pe_faults+k]
      );
  endtask

  static function automatic bit [31:0] pe_header(input int port, input int index);
    if (pe_faults + index >= links[port].fault_header.size()) return 32'd0;
    return links[port].fault_header[pe_faults+index];
  endfunction

  // The log, the status bit and the counters after the faults, and traffic still moving both
  // ways. With timeouts set the hop replayed on its timer, and every replay must come from a
  // timeout. Whether an ignored NAK counts in NAK_RCVD is left open, so it is only printed.
  static task automatic pe_finish(input int port, input string name, input bit [7:0] code,
                                  input bit [31:0] detail, input int count, input bit timeouts,
                                  input bit nak_field);
    bit [31:0] word;
    bit [31:0] values[2][COUNTERS];
    int index;
    repeat (PE_SETTLE) @(posedge clk);

    // log and interrupt
    apb_read(PE_REG_ERRLOG_CODE, word);
    check(word == (PE_LOG_VALID | (32'(port) << 8) | 32'(code)), $sformatf(
          "%s: ERRLOG_CODE 0x%08h, expected code 0x%02h of port %s", name, word, code, port_name(port)
          ));
    apb_read(PE_REG_ERRLOG_DETAIL, word);
    check(word == detail, $sformatf("%s: ERRLOG_DETAIL 0x%08h, expected 0x%08h", name, word, detail));
    apb_read(PE_REG_IRQ_STATUS, word);
    check(word == 32'h1 << (PE_IRQ_PROTO + port), $sformatf(
          "%s: IRQ_STATUS 0x%04h, expected only the protocol error bit of port %s",
          name,
          word,
          port_name(
              port
          )
          ));
    check(irq, $sformatf("%s: irq low with the protocol error bit set and enabled", name));

    // counters
    for (int p = 0; p < 2; p++)
      for (int i = 0; i < PE_WATCHED; i++) begin
        index = PE_WATCHED_INDEX[i];
        read_counter(p, index, values[p][index]);
      end
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < PE_WATCHED; i++) begin
        index = PE_WATCHED_INDEX[i];
        if (p == port && index == CNT_PROTO_ERR)
          check(values[p][index] == 32'(count), $sformatf(
                "%s: PROTO_ERR of port %s is %0d, expected %0d",
                name,
                port_name(
                    p
                ),
                values[p][index],
                count
                ));
        else if (p == port && timeouts && index == CNT_TIMEOUTS)
          check(values[p][index] >= 1, $sformatf(
                "%s: no replay timeout at port %s", name, port_name(p)));
        else if (p == port && timeouts && index == PE_CNT_REPLAYS)
          check(values[p][index] == values[p][CNT_TIMEOUTS], $sformatf(
                "%s: REPLAYS of port %s is %0d with %0d timeouts",
                name,
                port_name(
                    p
                ),
                values[p][index],
                values[p][CNT_TIMEOUTS]
                ));
        else if (p == port && nak_field && index == PE_CNT_NAK_RCVD)
          $display("%s: NAK_RCVD of port %s is %0d", name, port_name(p), values[p][index]);
        else
          check(values[p][index] == 0, $sformatf(
                "%s: %s of port %s is %0d", name, COUNTER_NAMES[index], port_name(p), values[p][index]
                ));
      end
    end

    // traffic both ways, and nothing the neighbors object to
    while (!(pe_moved(0) && pe_moved(1)) && !pe_waited_too_long()) @(posedge clk);
    for (int p = 0; p < 2; p++) begin
      check(pe_moved(p), $sformatf(
            "%s: only %0d flits from port %s delivered during the case",
            name,
            pe_delivered_from(
                p
            ) - pe_delivered[p],
            port_name(
                p
            )
            ));
      check(links[p].naks_received == pe_naks[p], $sformatf(
            "%s: the retimer sent %0d NAKs to neighbor %s",
            name,
            links[p].naks_received - pe_naks[p],
            port_name(
                p
            )
            ));
      check(links[p].errors == pe_errors[p], $sformatf(
            "%s: neighbor %s found %0d errors in what the retimer sent",
            name,
            port_name(
                p
            ),
            links[p].errors - pe_errors[p]
            ));
      if (!(timeouts && p == port))
        check(links[p].timeouts == pe_timeouts[p], $sformatf(
              "%s: neighbor %s replayed on its timer", name, port_name(p)));
    end

    apb_write(PE_REG_IRQ_STATUS, PE_IRQ_ALL);
    repeat (2) @(posedge clk);
    check(!irq, $sformatf("%s: irq still high after IRQ_STATUS was cleared", name));
  endtask

  // ------------------------------------------------------------------------------------------
  // ACK or NAK outside the window
  // ------------------------------------------------------------------------------------------
  // The neighbor holds its ACK, so the retimer keeps flits the neighbor already has. The ACK
  // of the previous flit less one is just below the window, and plus 128 is past its far end
  // for any number of flits in flight. If the field freed anything, the replay on the timer
  // would not start at the flit after the last true ACK.
  static task automatic pe_case_ack(input int port, input bit nak);
    tb_nbr_link link;
    longint first;
    string name;
    name = nak ? "nak_outside" : "ack_outside";
    link = links[port];
    pe_start(port, name);
    link.ack_freeze = 1'b1;
    while (link.expect_seq - link.ack_wire < 4 && !pe_waited_too_long()) @(posedge clk);
    first = link.ack_wire + 1;
    check(link.arrivals.exists(first), $sformatf(
          "%s: seq %0d never reached neighbor %s", name, first, port_name(port)));
    link.add_fault(nak ? link.FAULT_NAK : link.FAULT_ACK, 0, 0, nak ? 128 : 255);
    pe_wait_faults(port, 1, name);
    while (!pe_replayed(link, first) && !pe_waited_too_long()) @(posedge clk);
    check(pe_replayed(link, first), $sformatf(
          "%s: seq %0d after the last true ACK was not replayed", name, first));
    link.ack_freeze = 1'b0;
    pe_finish(port, name, PE_LOG_ACK, 32'd0, 1, 1'b1, nak);
  endtask

  // ------------------------------------------------------------------------------------------
  // credit count outside the window, or a credit stack past NUM_STACKS
  // ------------------------------------------------------------------------------------------
  // The neighbor stops granting one stack and waits until the retimer has used every credit of
  // it with more of its flits waiting. A count 128 ahead of the last one is outside the
  // window. A stack field past NUM_STACKS carries the count of the stalled stack plus 64, which
  // that stack would accept. Either way no flit of the stack may follow.
  static task automatic pe_case_credit(input int port, input bit past_stacks);
    tb_nbr_link link;
    longint held;
    int stack;
    int field;
    string name;
    name = past_stacks ? "credit_stack" : "credit_outside";
    link = links[port];
    if (past_stacks) begin
      field = NUM_STACKS + port % (4 - NUM_STACKS);
      stack = (field - NUM_STACKS) % NUM_STACKS;
    end else begin
      stack = (port + 1) % NUM_STACKS;
      field = stack;
    end
    pe_start(port, name);
    link.stall[stack] = 1'b1;
    while (!pe_credit_used(port, stack) && !pe_waited_too_long()) @(posedge clk);
    check(pe_credit_used(port, stack), $sformatf(
          "%s: stack %0d never used its credit toward neighbor %s", name, stack, port_name(port)));
    held = link.committed[stack];
    link.add_fault(link.FAULT_CREDIT, field, stack, past_stacks ? 64 : 128);
    pe_wait_faults(port, 1, name);
    repeat (PE_HOLD) @(posedge clk);
    check(link.committed[stack] == held, $sformatf(
          "%s: neighbor %s committed %0d flits of stack %0d without credit",
          name,
          port_name(
              port
          ),
          link.committed[stack] - held,
          stack
          ));

    // the next true count still counts from the last good one
    link.stall[stack] = 1'b0;
    while (link.committed[stack] == held && !pe_waited_too_long()) @(posedge clk);
    check(link.committed[stack] > held, $sformatf(
          "%s: stack %0d did not move again toward neighbor %s", name, stack, port_name(port)));
    pe_finish(port, name, PE_LOG_CREDIT, pe_header(port, 0), 1, 1'b0, 1'b0);
  endtask

  // ------------------------------------------------------------------------------------------
  // NOP behind E, which must neither NAK nor count as a gap
  // ------------------------------------------------------------------------------------------
  static task automatic pe_case_nop(input int port);
    pe_start(port, "nop_behind");
    links[port].add_fault(links[port].FAULT_NOP_BEHIND);
    pe_wait_faults(port, 1, "nop_behind");
    pe_finish(port, "nop_behind", PE_LOG_NOP_BEHIND, pe_header(port, 0), 1, 1'b0, 1'b0);
  endtask

  // ------------------------------------------------------------------------------------------
  // two errors in consecutive flits: only the first is logged
  // ------------------------------------------------------------------------------------------
  // Port A sends a credit count one behind and then an ACK outside the window, port B the
  // same two errors the other way round, so the detail tells which one was kept.
  static task automatic pe_case_pair(input int port);
    tb_nbr_link link;
    int stack;
    link  = links[port];
    stack = port % NUM_STACKS;
    pe_start(port, "pair");
    if (port == 0) begin
      link.add_fault(link.FAULT_CREDIT, stack, stack, 255);
      link.add_fault(link.FAULT_ACK, 0, 0, 128);
    end else begin
      link.add_fault(link.FAULT_ACK, 0, 0, 128);
      link.add_fault(link.FAULT_CREDIT, stack, stack, 128);
    end
    pe_wait_faults(port, 2, "pair");
    if (link.fault_slot.size() >= pe_faults + 2)
      check(link.fault_slot[pe_faults+1] == link.fault_slot[pe_faults] + 1, $sformatf(
            "pair: faults %0d slots apart", link.fault_slot[pe_faults+1] - link.fault_slot[pe_faults]
            ));
    if (port == 0) pe_finish(port, "pair", PE_LOG_CREDIT, pe_header(port, 0), 2, 1'b0, 1'b0);
    else pe_finish(port, "pair", PE_LOG_ACK, 32'd0, 2, 1'b0, 1'b0);
  endtask

  // ------------------------------------------------------------------------------------------
  // every case on both ports, under random traffic of about a third of the flit slots
  // ------------------------------------------------------------------------------------------
  static task automatic run_proto_errors();
    for (int s = 0; s < NUM_STACKS; s++) begin
      la.rate[s] = 320 / NUM_STACKS;
      lb.rate[s] = 320 / NUM_STACKS;
    end
    apb_write(PE_REG_IRQ_ENABLE, 32'h3 << PE_IRQ_PROTO);
    wait_delivered(200);
    for (int port = 0; port < 2; port++) begin
      pe_case_ack(port, 1'b0);
      pe_case_ack(port, 1'b1);
      pe_case_credit(port, 1'b0);
      if (NUM_STACKS < 4) pe_case_credit(port, 1'b1);
      pe_case_nop(port);
      pe_case_pair(port);
    end
    drain();
  endtask

  static task automatic run_proto_group(input string name, output bit found);
    found = 1'b1;
    case (name)
      "proto_errors": run_proto_errors();
      default: found = 1'b0;
    endcase
  endtask
endclass
