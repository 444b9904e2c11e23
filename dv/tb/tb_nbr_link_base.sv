// Link-layer hook of tb_nbr_phy and the plain partner that only sends NOPs.
//
// Hook: tb_nbr_phy calls next_tx_flit() once per transmit flit slot and sends what it returns
// (header, payload and CRC as given, parity filled by the neighbor). It calls rx_flit() for every
// received flit, with good set when both RS syndromes are zero and the CRC is right, and rx_null()
// instead for a nullified flit (clean syndromes, CRC field complemented). link_clear() comes when
// a DETECT exchange clears the hop's link-layer state (either kept flag 0, or TRN_DOWN), link_up()
// when the hop enters ACTIVE, and link_down() when an active hop leaves ACTIVE. The lp_ calls come
// from the low-power handshake. The neighbor keeps null_ok and peer_null_ok up to date from the
// TRN_DETECT messages it sends and receives.
class tb_nbr_link_base;

  /* verilator lint_off UNUSEDSIGNAL */  // for messages of derived partners
  string name;
  /* verilator lint_on UNUSEDSIGNAL */
  int num_stacks;
  int unsigned rx_good;
  int unsigned rx_bad;
  int unsigned rx_nullified;
  int unsigned tx_count;
  bit [1:0] credit_stack;

  // NULL_OK as we sent it in our last TRN_DETECT, and as the other end sent it
  bit null_ok;
  bit peer_null_ok;

  function new(string link_name = "link", int stacks = 4);
    name = link_name;
    num_stacks = stacks;
    rx_good = 0;
    rx_bad = 0;
    rx_nullified = 0;
    tx_count = 0;
    null_ok = 1'b1;
    peer_null_ok = 1'b0;
    credit_stack = 2'd0;
  endfunction

  // NOP: next payload seq 0, nothing acknowledged, no credit granted
  virtual function bit [2047:0] next_tx_flit();
    bit [2047:0] flit;
    flit = '0;
    flit[31:0] = tb_pkg::make_hdr(tb_pkg::TYPE_NOP, 2'd0, 8'd0, 8'd255, 1'b0, credit_stack, 8'd0);
    flit = tb_pkg::flit_set_crc(flit);
    credit_stack = (int'(credit_stack) + 1 >= num_stacks) ? 2'd0 : credit_stack + 2'd1;
    tx_count++;
    return flit;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the plain partner only counts flits
  virtual function void rx_flit(bit [2047:0] flit, bit good);
    if (good) rx_good++;
    else rx_bad++;
  endfunction

  // clean RS codewords and a complemented CRC
  virtual function void rx_null(bit [2047:0] flit);
    rx_nullified++;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  virtual function void link_clear();
  endfunction

  virtual function void link_up();
  endfunction

  virtual function void link_down();
  endfunction

  // low-power handshake: mark the request, ask whether we may confirm, hold back new payload
  virtual function void lp_mark();
  endfunction

  virtual function bit lp_quiet();
    return 1'b1;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  virtual function void lp_hold(bit on);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endclass
