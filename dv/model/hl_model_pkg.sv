`include "hl_defs.vh"

package hl_model_pkg;

`include "hl_model_arith.svh"
`include "hl_model_record.svh"
`include "hl_model_detect.svh"
`include "hl_model_tree.svh"

  typedef enum int {
    BANK_FREE     = 0,
    BANK_WRITING  = 1,
    BANK_READY    = 2,
    BANK_READING  = 3,
    BANK_DRAINING = 4
  } bank_state_e;

  typedef enum int {
    CNT_SAT_IN  = 0,
    CNT_SAT_ROT = 1,
    CNT_SAT_LLR = 2,
    CNT_CLAMP   = 3,
    CNT_RANK    = 4,
    CNT_ERR_VEC = 5
  } counter_e;

  class hl_bank;
    int  set_id;
    int  nss;
    int  nrx;
    bit  closed;              // tlast of its set seen
    int  state;               // projected state after the last transfer
    bit [`HL_QGRP_W-1:0] q[int];
    bit [`HL_RGRP_W-1:0] r[int];

    function void clear();
      q.delete();
      r.delete();
      set_id = 0;
      nss = 1;
      nrx = 1;
      closed = 1'b0;
      state = BANK_FREE;
    endfunction
  endclass

  class hl_model;
    int bank_tones;
    int k_max;
    int max_streams;
    int max_rx;
    int inconsistencies;      // transfers that no legal bank state explains
    bit quiet;                // no message on an inconsistency

    // REGISTERS
    bit [4:0]  mode_reg;
    bit [11:0] modulation_reg;
    bit [14:0] llr_reg;
    bit [4:0]  act_mode;
    bit [11:0] act_modulation;
    bit [14:0] act_llr;
    bit        armed;
    // A caller that steps the model by cycles calls begin_cycle() before the transfers of each cycle.
    // Without it every call counts as a cycle of its own.
    bit        cycle_steps;           // begin_cycle() has been called
    bit        armed_at_start;        // armed at the start of the current cycle
    bit [`HL_STATUS_W-1:0] status;
    bit [`HL_STATUS_W-1:0] irq_enable;
    bit [15:0] swap_wait;
    bit [31:0] counter[6];

    // BANKS
    hl_bank    banks[2];
    bit        rx_last_call;
    bit        rx_changed_banks;
    bit [15:0] rx_bank_reg;

    // CHANNEL SET FRAMING
    bit          in_set;
    int          set_bank;
    int          set_nss;
    int          set_nrx;
    int          set_id;
    bit          set_geom;            // set beyond the build, no tone written
    int          tone_cols;
    int          tone_index;
    bit [15:0]   tone_nvar;
    bit [127:0]  tone_data[4];

    // RECEIVE SIDE
    bit          after_tlast;
    bit [`HL_LLR_DATA_W-1:0]  exp_data[$];
    bit [`HL_LLR_TUSER_W-1:0] exp_user[$];
    bit                       exp_last[$];

    function new(int bank_tones = 2048, int k_max = 16, int max_streams = 4, int max_rx = 4);
      this.bank_tones = bank_tones;
      this.k_max = k_max;
      this.max_streams = max_streams;
      this.max_rx = max_rx;
      inconsistencies = 0;
      banks[0] = new();
      banks[1] = new();
      reset();
      if (!(bank_tones inside {256, 2048}) || !(k_max inside {4, 8, 12, 16}) || max_streams < 2 ||
          max_streams > 4 || max_rx < max_streams || max_rx > 4)
        inconsistent($sformatf("build sizes BANK_TONES %0d K_MAX %0d MAX_STREAMS %0d MAX_RX %0d", bank_tones,
                               k_max, max_streams, max_rx));
    endfunction

    function void reset();
      mode_reg = `HL_MODE_RESET;
      modulation_reg = `HL_MODUL_RESET;
      llr_reg = `HL_LLR_RESET;
      act_mode = mode_reg;
      act_modulation = modulation_reg;
      act_llr = llr_reg;
      armed = 1'b0;
      armed_at_start = 1'b0;
      status = '0;
      irq_enable = '0;
      swap_wait = '0;
      foreach (counter[i]) counter[i] = '0;
      banks[0].clear();
      banks[1].clear();
      rx_last_call = 1'b0;
      rx_changed_banks = 1'b0;
      rx_bank_reg = '0;
      in_set = 1'b0;
      set_bank = -1;
      set_geom = 1'b0;
      tone_cols = 0;
      after_tlast = 1'b1;
      exp_data.delete();
      exp_user.delete();
      exp_last.delete();
    endfunction

    function void begin_cycle();
      cycle_steps = 1'b1;
      armed_at_start = armed;
    endfunction

    // A sop beat that takes the armed set does not unlock it before the end of its cycle. Within a
    // cycle only that sop can disarm the set ahead of a pending-set write, because the write is the
    // one APB access of the cycle.
    function bit pending_locked();
      return armed || (cycle_steps && armed_at_start);
    endfunction

    // HELPERS
    function void inconsistent(string what);
      inconsistencies++;
      if (!quiet && inconsistencies <= 20) $display("ERROR hl_model: %s", what);
    endfunction

    function void count(counter_e which);
      if (counter[which] != 32'hFFFF_FFFF) counter[which]++;
    endfunction

    static function int reg_state(bit [15:0] bank_reg, int b);
      return int'(bank_reg[8*b +: 3]);
    endfunction

    static function int reg_set(bit [15:0] bank_reg, int b);
      return int'(bank_reg[8*b + 4 +: 4]);
    endfunction

    // BANK OBSERVATION
    // Banks change state between transfers without the model seeing it. A
    // bank that left writing or ready for free can only have been freed by a
    // discard, so the discard status bit is recovered from that change.
    function void observe_banks(bit [15:0] bank_reg);
      for (int b = 0; b < 2; b++) begin
        int st = reg_state(bank_reg, b);
        if (st > BANK_DRAINING) inconsistent($sformatf("bank %0d state code %0d", b, st));
        if (st == BANK_FREE && (banks[b].state == BANK_READY ||
                                (banks[b].state == BANK_WRITING && banks[b].closed)))
          status[`HL_ST_SET_DISCARD] = 1'b1;
        if (st == BANK_FREE && banks[b].state == BANK_WRITING && !banks[b].closed)
          inconsistent($sformatf("bank %0d freed while its set is open", b));
        if (st != BANK_FREE && reg_set(bank_reg, b) != banks[b].set_id)
          inconsistent($sformatf("bank %0d holds set %0d, model has %0d", b, reg_set(bank_reg, b),
                                 banks[b].set_id));
        banks[b].state = st;
      end
    endfunction

    // CHANNEL SETS
    function void write_tone();
      bit [511:0] h_raw, h_norm;
      bit [3:0]   exp_value;
      bit [16:0]  sigma, sn;
      bit [3:0]   nshift;
      bit         clamp;
      bit [`HL_QGRP_W-1:0] q;
      bit [`HL_RGRP_W-1:0] r;

      for (int c = 0; c < 4; c++)
        for (int lane = 0; lane < 4; lane++)
          h_raw[(4*c + lane)*32 +: 32] = (c < set_nss) ? tone_data[c][32*lane +: 32] : 32'd0;
      tone_normalize(h_raw, tone_nvar, set_nss, set_nrx, h_norm, exp_value, sigma, clamp, nshift, sn);
      qr_record(h_norm, sigma, nshift, sn, exp_value, set_nss, clamp, q, r);

      if (clamp) begin
        count(CNT_CLAMP);
        status[`HL_ST_SIGMA_CLAMP] = 1'b1;
      end
      for (int i = 0; i < set_nss; i++)
        if (r[`HL_RGRP_RANK_LSB + i]) begin
          count(CNT_RANK);
          status[`HL_ST_RANK] = 1'b1;
          break;
        end

      if (set_bank >= 0) begin
        banks[set_bank].q[tone_index] = q;
        banks[set_bank].r[tone_index] = r;
      end
    endfunction

    function void csi_beat(bit [127:0] data, bit [35:0] user, bit last, bit [15:0] bank_reg);
      int tone = int'(user[`HL_CSI_TONE_LSB +: `HL_TONE_W]);
      int nss = int'(user[`HL_CSI_NSS_LSB +: 2]) + 1;
      int nrx = int'(user[`HL_CSI_NRX_LSB +: 2]) + 1;
      int id = int'(user[`HL_CSI_SET_LSB +: `HL_SET_ID_W]);
      bit discard = user[`HL_CSI_DISCARD_BIT];

      // A call with the bank word of an s_rx transfer that changed the banks
      // belongs to the same cycle, so the projection already holds that cycle.
      if (!(rx_last_call && rx_changed_banks && bank_reg == rx_bank_reg)) observe_banks(bank_reg);
      rx_last_call = 1'b0;

      // SET START
      if (!in_set) begin
        if (discard)
          for (int b = 0; b < 2; b++)
            if (banks[b].state == BANK_READY) begin
              banks[b].state = BANK_FREE;
              status[`HL_ST_SET_DISCARD] = 1'b1;
            end
        set_bank = -1;
        for (int b = 1; b >= 0; b--)
          if (reg_state(bank_reg, b) == BANK_FREE) set_bank = b;
        if (set_bank < 0) inconsistent("channel set started with no free bank");
        else begin
          banks[set_bank].clear();
          banks[set_bank].set_id = id;
          banks[set_bank].nss = nss;
          banks[set_bank].nrx = nrx;
          banks[set_bank].state = BANK_WRITING;
        end
        in_set = 1'b1;
        set_nss = nss;
        set_nrx = nrx;
        set_id = id;
        set_geom = (nss > max_streams || nrx > max_rx);
        tone_cols = 0;
        if (nrx < nss) status[`HL_ST_CSI_NRX] = 1'b1;
        if (set_geom) status[`HL_ST_CSI_GEOM] = 1'b1;
      end else if (nss != set_nss || nrx != set_nrx || id != set_id)
        status[`HL_ST_CSI_FRAME] = 1'b1;

      // TONE FRAMING
      if (tone_cols > 0 && tone != tone_index) begin
        status[`HL_ST_CSI_TONE] = 1'b1;
        tone_cols = 0;
      end
      if (tone_cols == 0) begin
        tone_index = tone;
        tone_nvar = user[`HL_CSI_NVAR_LSB +: `HL_CSI_NVAR_W];
      end
      tone_data[tone_cols] = data;
      tone_cols++;
      if (tone >= bank_tones) status[`HL_ST_CSI_RANGE] = 1'b1;
      if (tone_cols == set_nss) begin
        if (tone_index < bank_tones && !set_geom) write_tone();
        tone_cols = 0;
      end

      // SET END
      if (last) begin
        if (tone_cols != 0) status[`HL_ST_CSI_FRAME] = 1'b1;
        tone_cols = 0;
        in_set = 1'b0;
        if (set_bank >= 0) banks[set_bank].closed = 1'b1;
      end
    endfunction

    // RECEIVED VECTORS
    function void rx_beat(bit [127:0] data, bit [16:0] user, bit last, bit [15:0] bank_reg);
      int  tone = int'(user[`HL_RX_TONE_LSB +: `HL_TONE_W]);
      bit  sop = user[`HL_RX_SOP_BIT];
      bit  swap = user[`HL_RX_SWAP_BIT];
      int  id = int'(user[`HL_RX_SET_LSB +: `HL_SET_ID_W]);
      bit  first = after_tlast || sop;
      int  reading = -1;
      int  bank = -1;
      bit  error = 1'b1;
      bit [`HL_LLR_DATA_W-1:0] lanes = '0;

      observe_banks(bank_reg);
      rx_last_call = 1'b1;
      rx_bank_reg = bank_reg;
      rx_changed_banks = 1'b0;

      // SYMBOL FLAGS
      if (sop && !after_tlast) status[`HL_ST_RX_FLAG] = 1'b1;
      if (swap && !first) status[`HL_ST_RX_FLAG] = 1'b1;
      after_tlast = last;

      // MODE SAMPLING
      if (sop && armed) begin
        act_mode = mode_reg;
        act_modulation = modulation_reg;
        act_llr = llr_reg;
        armed = 1'b0;
      end

      // BANK RULES
      for (int b = 0; b < 2; b++)
        if (reg_state(bank_reg, b) == BANK_READING) reading = b;
      if (reading >= 0 && reg_set(bank_reg, reading) == id) begin
        bank = reading;
      end else if (first) begin
        for (int b = 1; b >= 0; b--)
          if (reg_state(bank_reg, b) == BANK_READY && reg_set(bank_reg, b) == id) bank = b;
        if (bank >= 0) begin
          banks[bank].state = BANK_READING;
          if (reading >= 0) banks[reading].state = BANK_DRAINING;
          rx_changed_banks = 1'b1;
        end else if (swap) begin
          bit newer = 1'b0;
          for (int b = 0; b < 2; b++)
            if (reg_state(bank_reg, b) == BANK_READY) begin
              int age = (id - reg_set(bank_reg, b)) & 15;
              if (age >= 1 && age <= 8) begin
                banks[b].state = BANK_FREE;
                status[`HL_ST_SET_DISCARD] = 1'b1;
                rx_changed_banks = 1'b1;
              end else newer = 1'b1;
            end
          if (!newer && swap_wait == 0) inconsistent("rule-3 beat admitted with no reason to give up");
          status[`HL_ST_SWAP_GIVEUP] = 1'b1;
        end
      end

      // DETECTION
      if (bank >= 0 && tone < bank_tones && banks[bank].q.exists(tone)) begin
        hl_record rec = new();
        bit sat_in, sat_rot, sat_llr;
        rec.unpack(banks[bank].q[tone], banks[bank].r[tone]);
        detect_vector(rec, data, banks[bank].nss, banks[bank].nrx, act_mode[1:0], act_modulation,
                      act_llr[7:0], act_llr[14:8], lanes, sat_in, sat_rot, sat_llr, act_mode[3:2], act_mode[4]);
        error = 1'b0;
        if (sat_in) count(CNT_SAT_IN);
        if (sat_rot) count(CNT_SAT_ROT);
        if (sat_llr) count(CNT_SAT_LLR);
        if (sat_in || sat_rot || sat_llr) status[`HL_ST_SAT] = 1'b1;
      end else begin
        count(CNT_ERR_VEC);
        status[`HL_ST_RX_ERR_VEC] = 1'b1;
      end

      exp_data.push_back(lanes);
      exp_user.push_back({error, sop, 11'(tone)});
      exp_last.push_back(last);
    endfunction

    function bit pop_expected(output bit [383:0] data, output bit [12:0] user, output bit last);
      if (exp_data.size() == 0) begin
        data = '0;
        user = '0;
        last = 1'b0;
        return 1'b0;
      end
      data = exp_data.pop_front();
      user = exp_user.pop_front();
      last = exp_last.pop_front();
      return 1'b1;
    endfunction

    function int expected_count();
      return exp_data.size();
    endfunction

    function bit rx_is_tree(bit [16:0] user);
      bit [4:0] mode = (user[`HL_RX_SOP_BIT] && armed) ? mode_reg : act_mode;
      return mode[1:0] == `HL_DET_KBEST;
    endfunction

    // REGISTERS
    function bit irq();
      return |(status & irq_enable);
    endfunction

    function bit [15:0] bank_word();
      bit [15:0] word = '0;
      for (int b = 0; b < 2; b++) begin
        int st = banks[b].state;
        if (st == BANK_DRAINING) st = BANK_FREE;
        if (st == BANK_WRITING && banks[b].closed) st = BANK_READY;
        word[8*b +: 3] = 3'(st);
        word[8*b + 4 +: 4] = 4'(banks[b].set_id);
      end
      return word;
    endfunction

    function bit [31:0] config_word();
      int log2_tones = log2_int(bank_tones);
      return {16'd0, 5'(log2_tones), 5'(k_max), 3'(max_rx), 3'(max_streams)};
    endfunction

    static function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb);
      bit [31:0] word = old;
      for (int i = 0; i < 4; i++)
        if (strb[i]) word[8*i +: 8] = data[8*i +: 8];
      return word;
    endfunction

    function void apb_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit slverr);
      bit [31:0] word;
      slverr = 1'b0;
      rx_last_call = 1'b0;
      case (addr)
        `HL_REG_CTRL: if (strb[0]) begin
          if (data[1]) armed = 1'b0;
          else if (data[0]) armed = 1'b1;
        end
        `HL_REG_MODE: begin
          word = merge({27'd0, mode_reg}, data, strb);
          if (pending_locked() || word[1:0] == 2'd3 || 4 * (int'(word[3:2]) + 1) > k_max) slverr = 1'b1;
          else mode_reg = word[4:0];
        end
        `HL_REG_MODULATION: begin
          word = merge({20'd0, modulation_reg}, data, strb);
          slverr = pending_locked();
          for (int s = 0; s < 4; s++)
            if (word[3*s +: 3] == 3'd7) slverr = 1'b1;
          if (!slverr) modulation_reg = word[11:0];
        end
        `HL_REG_LLR: begin
          word = merge({17'd0, llr_reg}, data, strb);
          if (pending_locked() || word[14:8] == 7'd0) slverr = 1'b1;
          else llr_reg = word[14:0];
        end
        `HL_REG_STATUS: status &= ~merge(32'd0, data, strb);
        `HL_REG_IRQ_ENABLE: irq_enable = `HL_STATUS_W'(merge(32'(irq_enable), data, strb));
        `HL_REG_SWAP_WAIT: swap_wait = merge({16'd0, swap_wait}, data, strb);
        `HL_REG_CNT_SAT_IN:  counter[CNT_SAT_IN] = '0;
        `HL_REG_CNT_SAT_ROT: counter[CNT_SAT_ROT] = '0;
        `HL_REG_CNT_SAT_LLR: counter[CNT_SAT_LLR] = '0;
        `HL_REG_CNT_CLAMP:   counter[CNT_CLAMP] = '0;
        `HL_REG_CNT_RANK:    counter[CNT_RANK] = '0;
        `HL_REG_CNT_ERR_VEC: counter[CNT_ERR_VEC] = '0;
        default: slverr = 1'b1;
      endcase
    endfunction

    function void apb_read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
      slverr = 1'b0;
      rx_last_call = 1'b0;
      case (addr)
        `HL_REG_ID:          data = `HL_ID_VALUE;
        `HL_REG_CONFIG:      data = config_word();
        `HL_REG_CTRL:        data = {31'd0, armed};
        `HL_REG_MODE:        data = {27'd0, mode_reg};
        `HL_REG_MODULATION:  data = {20'd0, modulation_reg};
        `HL_REG_LLR:         data = {17'd0, llr_reg};
        `HL_REG_ACT_MODE:    data = {27'd0, act_mode};
        `HL_REG_ACT_MODUL:   data = {20'd0, act_modulation};
        `HL_REG_ACT_LLR:     data = {17'd0, act_llr};
        `HL_REG_STATUS:      data = 32'(status);
        `HL_REG_IRQ_ENABLE:  data = 32'(irq_enable);
        `HL_REG_BANK:        data = {16'd0, bank_word()};
        `HL_REG_SWAP_WAIT:   data = {16'd0, swap_wait};
        `HL_REG_CNT_SAT_IN:  data = counter[CNT_SAT_IN];
        `HL_REG_CNT_SAT_ROT: data = counter[CNT_SAT_ROT];
        `HL_REG_CNT_SAT_LLR: data = counter[CNT_SAT_LLR];
        `HL_REG_CNT_CLAMP:   data = counter[CNT_CLAMP];
        `HL_REG_CNT_RANK:    data = counter[CNT_RANK];
        `HL_REG_CNT_ERR_VEC: data = counter[CNT_ERR_VEC];
        default: begin
          data = '0;
          slverr = 1'b1;
        end
      endcase
    endfunction

    // RECORD ACCESS FOR UNIT TESTS
    function void qr_record(input bit [511:0] h_norm, input bit [`HL_SIGMA_W-1:0] sigma,
                            input bit [`HL_NSHIFT_W-1:0] nshift, input bit [`HL_SIGMA_W-1:0] sn,
                            input bit [`HL_EXP_W-1:0] exp_value, input int nss, input bit clamp,
                            output bit [`HL_QGRP_W-1:0] qgrp, output bit [`HL_RGRP_W-1:0] rgrp);
      hl_qr_work qr = new();
      hl_record rec = new();
      qr.run(h_norm, longint'(sigma), nss);
      rec.build(qr, int'(nshift), longint'(sn), int'(exp_value), nss, clamp);
      qgrp = rec.pack_q();
      rgrp = rec.pack_r();
    endfunction

    function void tone_normalize(input bit [511:0] h_raw, input bit [15:0] nvar, input int nss,
                                 input int nrx, output bit [511:0] h_norm, output bit [`HL_EXP_W-1:0] exp_value,
                                 output bit [`HL_SIGMA_W-1:0] sigma, output bit clamp,
                                 output bit [`HL_NSHIFT_W-1:0] nshift, output bit [`HL_SIGMA_W-1:0] sn);
      int     e, n;
      longint s, s_noise;
      normalize_tone(h_raw, nvar, nss, nrx, h_norm, e, s, clamp, n, s_noise);
      exp_value = `HL_EXP_W'(e);
      sigma = `HL_SIGMA_W'(s);
      nshift = `HL_NSHIFT_W'(n);
      sn = `HL_SIGMA_W'(s_noise);
    endfunction
  endclass

endpackage
