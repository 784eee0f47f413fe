// ============================================================================
// trv_tb_dll.svh : data link layer controller model of one port
// ============================================================================

class trv_dll_model;
  virtual trv_dll_if vif;
  int                port;

  // Pacing in beats per cycle, as numerator and denominator
  int     rx_rate_num = 100;
  int     rx_rate_den = 173;
  int     tx_rate_num = 100;
  int     tx_rate_den = 173;

  // Link
  int     link_delay = 40;
  bit     pulled;
  int     link_count;
  bit     link_up;
  int     link_rises;

  // A controller that drops its link late keeps link_up high for down_delay
  // cycles after link_disable rises. If link_disable falls within them, the
  // link never goes down.
  int     down_delay = 0;
  int     down_count;

  // Receive side (toward the block)
  trv_tlp   rx_queue[$];
  trv_tlp   rx_sent[$];
  dw_queue_t rx_dws;
  trv_tlp   rx_current;
  int       rx_beat;
  int       rx_beats;
  bit       rx_valid;
  int       rx_tokens;
  longint   credit_alloc[4];
  longint   credit_used[4];
  longint   rx_beats_total;

  // A TLP forced onto the stream with the link down takes its credits only
  // if it is accepted after the link has come up
  bit       rx_forced;

  // Transmit side (from the block)
  dw_queue_t tx_dws;
  bit        tx_in_tlp;
  bit        tx_ready;
  int        tx_tokens;
  longint    tx_first_cycle;
  longint    tx_present_cycle;
  bit        tx_presenting;
  trv_tlp    tx_got[$];
  int        nullified;
  longint    tx_beats_total;
  longint    tx_last_beat_cycle;
  bit [7:0]  txfc_hdr_limit[3];
  bit [11:0] txfc_data_limit[3];
  bit [5:0]  txfc_inf = 6'h3F;
  longint    tx_hdr_used[3];
  longint    tx_data_used[3];
  int        credit_return_delay = 60;

  // Limits given again at every rise of link_up, as InitFC does
  bit        init_at_link_up;
  bit [7:0]  txfc_hdr_init[3];
  bit [11:0] txfc_data_init[3];
  bit [5:0]  txfc_inf_init;

  // A link partner that stops taking TLPs holds m_tx_ready low until its
  // link is disabled, and then takes and discards every beat
  bit        tx_hold;

  // A pulled link leaves the transmit TLP in progress open, so that its
  // nullified end is still checked
  bit        tx_across_down;
  longint    return_due[$];
  int        return_class[$];
  int        return_data[$];

  function new(virtual trv_dll_if vif_handle, int port_index);
    vif = vif_handle;
    port = port_index;
    foreach (txfc_hdr_limit[c]) begin
      txfc_hdr_limit[c] = 8'($urandom);
      txfc_data_limit[c] = 12'($urandom);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Test controls
  // --------------------------------------------------------------------------
  function void send(trv_tlp tlp);
    tlp.port = port;
    rx_queue.push_back(tlp);
  endfunction

  function bit rx_idle();
    return rx_queue.size() == 0 && rx_current == null;
  endfunction

  // Finite posted and non-posted limits that the link partner raises as it
  // frees its buffers, completions stay infinite
  function void set_finite_credits(int ph, int pd, int nph, int npd);
    txfc_inf = 6'b110000;
    txfc_hdr_limit[CLASS_P] = 8'(ph);
    txfc_data_limit[CLASS_P] = 12'(pd);
    txfc_hdr_limit[CLASS_NP] = 8'(nph);
    txfc_data_limit[CLASS_NP] = 12'(npd);
  endfunction

  // The present limits become the advertisement of every later link-up, and
  // returns still due from before a link-down are dropped at the rise
  function void advertise_at_link_up();
    init_at_link_up = 1;
    txfc_hdr_init = txfc_hdr_limit;
    txfc_data_init = txfc_data_limit;
    txfc_inf_init = txfc_inf;
  endfunction

  function longint credits_free(int fc_class);
    return credit_alloc[fc_class] - credit_used[fc_class];
  endfunction

  // --------------------------------------------------------------------------
  // Clocked behaviour
  // --------------------------------------------------------------------------
  task run();
    drive_idle_rx();
    vif.tx_ready <= 1'($urandom);
    vif.link_up <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) reset_state();
      else begin
        step_link();
        step_rx();
        step_tx();
      end
      drive_credit_limits();
    end
  endtask

  function void reset_state();
    link_up = 0;
    link_count = 0;
    down_count = 0;
    rx_valid = 0;
    rx_tokens = rx_rate_den;
    tx_tokens = 0;
    tx_in_tlp = 0;
    tx_presenting = 0;
    if (rx_current != null) rx_current = null;
    vif.link_up <= 1'b0;
    vif.tx_ready <= 1'($urandom);
    drive_idle_rx();
  endfunction

  function void drive_idle_rx();
    bit [`TRV_DATA_W-1:0] junk;
    for (int i = 0; i < `TRV_DW_PER_BEAT; i++) junk[32*i+:32] = $urandom;
    vif.rx_valid <= 1'b0;
    vif.rx_sop <= 1'($urandom);
    vif.rx_eop <= 1'($urandom);
    vif.rx_last_dw <= 4'($urandom);
    vif.rx_data <= junk;
  endfunction

  function void drive_credit_limits();
    vif.txfc_ph_limit <= txfc_hdr_limit[CLASS_P];
    vif.txfc_nph_limit <= txfc_hdr_limit[CLASS_NP];
    vif.txfc_cplh_limit <= txfc_hdr_limit[CLASS_CPL];
    vif.txfc_pd_limit <= txfc_data_limit[CLASS_P];
    vif.txfc_npd_limit <= txfc_data_limit[CLASS_NP];
    vif.txfc_cpld_limit <= txfc_data_limit[CLASS_CPL];
    vif.txfc_inf <= txfc_inf;
  endfunction

  // --------------------------------------------------------------------------
  // Link state
  // --------------------------------------------------------------------------
  function void step_link();
    bit up_next;
    if (pulled) begin
      up_next = 0;
      link_count = 0;
    end else if (vif.link_disable && link_up && down_count < down_delay) begin
      up_next = 1;
      down_count++;
    end else if (vif.link_disable) begin
      up_next = 0;
      link_count = 0;
    end else if (link_count < link_delay) begin
      up_next = 0;
      link_count++;
    end else up_next = 1;
    if (!vif.link_disable) down_count = 0;

    // Credit increments seen in the cycle just ended
    if (vif.link_up) begin
      credit_alloc[FC_PH] += longint'(vif.rxfc_ph_inc);
      credit_alloc[FC_PD] += longint'(vif.rxfc_pd_inc);
      credit_alloc[FC_NPH] += longint'(vif.rxfc_nph_inc);
      credit_alloc[FC_NPD] += longint'(vif.rxfc_npd_inc);
      for (int c = 0; c < 4; c++) begin
        if (credits_free(c) > longint'(ADVERTISED[c]))
          tb_error($sformatf("port %0d credit class %0d returned %0d above the %0d advertised", port,
                             c, credits_free(c) - longint'(ADVERTISED[c]), ADVERTISED[c]));
      end
    end else if (vif.rxfc_ph_inc != 0 || vif.rxfc_pd_inc != 0 || vif.rxfc_nph_inc != 0 ||
                 vif.rxfc_npd_inc != 0)
      tb_error($sformatf("port %0d credit increment while link_up is low", port));

    if (up_next && !link_up) begin
      link_rises++;
      for (int c = 0; c < 4; c++) begin
        credit_alloc[c] = 0;
        credit_used[c] = 0;
      end
      for (int c = 0; c < 3; c++) begin
        tx_hdr_used[c] = 0;
        tx_data_used[c] = 0;
      end
      if (init_at_link_up) begin
        txfc_hdr_limit = txfc_hdr_init;
        txfc_data_limit = txfc_data_init;
        txfc_inf = txfc_inf_init;
        return_due.delete();
        return_class.delete();
        return_data.delete();
      end
    end
    if (!up_next && link_up) begin
      rx_queue_abort();
      if (!tx_across_down) begin
        tx_in_tlp = 0;
        tx_dws.delete();
      end
    end
    link_up = up_next;
    vif.link_up <= up_next;
  endfunction

  // Present a one-beat TLP in the current cycle, whatever the link and the
  // credits, for an access in the first cycle after reset
  function void present_now(trv_tlp tlp);
    bit [`TRV_DATA_W-1:0] beat;
    tlp.port = port;
    rx_current = tlp;
    rx_dws = tlp.pack();
    rx_beat = 0;
    rx_beats = 1;
    rx_valid = 1;
    rx_forced = 1;
    for (int i = 0; i < `TRV_DW_PER_BEAT; i++)
      beat[32*i+:32] = (i < rx_dws.size()) ? rx_dws[i] : $urandom;
    vif.rx_valid <= 1'b1;
    vif.rx_sop <= 1'b1;
    vif.rx_eop <= 1'b1;
    vif.rx_last_dw <= 4'(rx_dws.size() - 1);
    vif.rx_data <= beat;
  endfunction

  // The beat taken in the last cycle with link_up high is booked first,
  // because step_rx only sees it after the link state has been stepped
  function void rx_queue_abort();
    if (rx_current != null && rx_valid && vif.rx_ready) begin
      rx_beats_total++;
      if (rx_beat == 0) rx_current.first_cycle = cycle;
      rx_beat++;
      if (rx_beat == rx_beats) begin
        rx_current.last_cycle = cycle;
        rx_sent.push_back(rx_current);
        rx_current = null;
      end
      rx_valid = 0;
    end
    if (rx_current != null) begin
      rx_current = null;
      rx_valid = 0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Receive stream toward the block
  // --------------------------------------------------------------------------
  function bit credits_ok(trv_tlp tlp);
    if (!tlp.has_class()) return 1;
    case (tlp.tlp_class())
      CLASS_P:
      return credits_free(FC_PH) >= 1 && credits_free(FC_PD) >= longint'(tlp.data_credits());
      CLASS_NP:
      return credits_free(FC_NPH) >= 1 && credits_free(FC_NPD) >= longint'(tlp.data_credits());
      default: return 1;
    endcase
  endfunction

  function void take_credits(trv_tlp tlp);
    if (!tlp.has_class()) return;
    case (tlp.tlp_class())
      CLASS_P: begin
        credit_used[FC_PH] += 1;
        credit_used[FC_PD] += longint'(tlp.data_credits());
      end
      CLASS_NP: begin
        credit_used[FC_NPH] += 1;
        credit_used[FC_NPD] += longint'(tlp.data_credits());
      end
      default: ;
    endcase
  endfunction

  function void step_rx();
    if (rx_tokens < rx_rate_den + rx_rate_num) rx_tokens += rx_rate_num;

    if (rx_valid && vif.rx_ready) begin
      rx_tokens -= rx_rate_den;
      rx_beats_total++;
      if (rx_forced && rx_beat == 0) begin
        rx_forced = 0;
        if (link_up) take_credits(rx_current);
      end
      if (rx_beat == 0) rx_current.first_cycle = cycle;
      rx_beat++;
      rx_valid = 0;
      if (rx_beat == rx_beats) begin
        rx_current.last_cycle = cycle;
        rx_sent.push_back(rx_current);
        rx_current = null;
      end
    end

    if (!rx_valid && rx_current == null && rx_queue.size() > 0 && link_up &&
        credits_ok(rx_queue[0])) begin
      rx_current = rx_queue.pop_front();
      take_credits(rx_current);
      rx_dws = rx_current.pack();
      rx_beat = 0;
      rx_beats = (rx_dws.size() + `TRV_DW_PER_BEAT - 1) / `TRV_DW_PER_BEAT;
    end

    if (!rx_valid && rx_current != null && rx_tokens >= rx_rate_den) begin
      bit [`TRV_DATA_W-1:0] beat;
      int base;
      base = rx_beat * `TRV_DW_PER_BEAT;
      for (int i = 0; i < `TRV_DW_PER_BEAT; i++) begin
        beat[32*i+:32] = (base + i < rx_dws.size()) ? rx_dws[base+i] : $urandom;
      end
      rx_valid = 1;
      vif.rx_valid <= 1'b1;
      vif.rx_sop <= (rx_beat == 0);
      vif.rx_eop <= (rx_beat == rx_beats - 1);
      vif.rx_last_dw <= 4'((rx_dws.size() - 1) % `TRV_DW_PER_BEAT);
      vif.rx_data <= beat;
    end else if (!rx_valid) drive_idle_rx();
  endfunction

  // --------------------------------------------------------------------------
  // Transmit stream from the block
  // --------------------------------------------------------------------------
  function void check_tx_credits(bit [31:0] dw0);
    trv_tlp header;
    dw_queue_t dws;
    int tlp_class;
    longint needed_data;
    header = new();
    dws.push_back(dw0);
    dws.push_back(0);
    dws.push_back(0);
    dws.push_back(0);
    void'(header.unpack(dws));
    tlp_class = header.tlp_class();
    needed_data = longint'(header.data_credits());
    tx_hdr_used[tlp_class] += 1;
    tx_data_used[tlp_class] += needed_data;
    if (!txfc_inf[2*tlp_class] && 8'(txfc_hdr_limit[tlp_class] - 8'(tx_hdr_used[tlp_class])) > 8'd128)
      tb_error($sformatf("port %0d sent class %0d beyond its header credit limit", port, tlp_class));
    if (!txfc_inf[2*tlp_class+1] && needed_data != 0 &&
        12'(txfc_data_limit[tlp_class] - 12'(tx_data_used[tlp_class])) > 12'd2048)
      tb_error($sformatf("port %0d sent class %0d beyond its data credit limit", port, tlp_class));
  endfunction

  // Limits of one class at the used counts once the returns still due have
  // arrived, so the returns do not reopen the class
  function void starve(int tlp_class);
    txfc_hdr_limit[tlp_class] = 8'(tx_hdr_used[tlp_class]);
    txfc_data_limit[tlp_class] = 12'(tx_data_used[tlp_class]);
    foreach (return_class[i]) begin
      if (return_class[i] == tlp_class) begin
        txfc_hdr_limit[tlp_class] -= 8'd1;
        txfc_data_limit[tlp_class] -= 12'(return_data[i]);
      end
    end
  endfunction

  function void step_tx();
    if (tx_tokens < tx_rate_den + tx_rate_num) tx_tokens += tx_rate_num;

    while (return_due.size() > 0 && return_due[0] <= cycle) begin
      int tlp_class;
      tlp_class = return_class.pop_front();
      txfc_hdr_limit[tlp_class] += 8'd1;
      txfc_data_limit[tlp_class] += 12'(return_data.pop_front());
      void'(return_due.pop_front());
    end

    if (vif.tx_valid && vif.tx_sop && !tx_presenting) begin
      tx_presenting = 1;
      tx_present_cycle = cycle;
    end
    if (tx_in_tlp && !vif.tx_valid)
      tb_error($sformatf("port %0d m_tx_valid dropped inside a TLP", port));
    if (vif.tx_valid && vif.tx_nullify && !vif.tx_eop)
      tb_error($sformatf("port %0d m_tx_nullify without eop", port));

    if (vif.tx_valid && vif.tx_ready) begin
      int dws;
      tx_tokens -= tx_rate_den;
      tx_beats_total++;
      tx_last_beat_cycle = cycle;
      if (vif.tx_sop) begin
        if (tx_in_tlp) tb_error($sformatf("port %0d sop inside a TLP", port));
        tx_dws.delete();
        tx_in_tlp = 1;
        tx_first_cycle = cycle;
        if (!link_up && !tx_across_down)
          tb_error($sformatf("port %0d TLP sent while link_up is low", port));
        check_tx_credits(vif.tx_data[31:0]);
      end else if (!tx_in_tlp) tb_error($sformatf("port %0d beat without sop", port));
      dws = vif.tx_eop ? int'(vif.tx_last_dw) + 1 : `TRV_DW_PER_BEAT;
      for (int i = 0; i < dws; i++) tx_dws.push_back(vif.tx_data[32*i+:32]);
      if (vif.tx_eop) begin
        tx_in_tlp = 0;
        tx_presenting = 0;
        if (vif.tx_nullify) nullified++;
        else finish_tx_tlp();
      end
    end

    tx_ready = tx_hold ? vif.link_disable : tx_tokens >= tx_rate_den;
    vif.tx_ready <= tx_ready;
  endfunction

  function void finish_tx_tlp();
    trv_tlp tlp = new();
    string problem;
    problem = tlp.unpack(tx_dws);
    if (problem != "") tb_error($sformatf("port %0d transmit: %s", port, problem));
    if (tlp.td) tb_error($sformatf("port %0d transmit TLP with TD set", port));
    tlp.port = port;
    tlp.first_cycle = tx_first_cycle;
    tlp.present_cycle = tx_present_cycle;
    tlp.last_cycle = cycle;
    tx_got.push_back(tlp);
    return_due.push_back(cycle + longint'(credit_return_delay));
    return_class.push_back(tlp.tlp_class());
    return_data.push_back(tlp.data_credits());
  endfunction
endclass
