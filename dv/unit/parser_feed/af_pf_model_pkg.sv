// Reference model of the frame checks, the feed walk and sequence tracking, one whole frame at a time
package af_pf_model_pkg;
  import af_pkg::*;

  typedef byte unsigned bytes_t[$];

  typedef struct {
    bit [31:0] instr;
    bit [63:0] price;
    bit [31:0] qty;
    bit [SET_W-1:0] set;
    int last_byte;
  } pf_lookup_t;

  class pf_result;
    bit pcs;
    bit ip_header;
    bit length;
    bit runt;
    bit giant;
    bit udp_length;
    int kept;
    bit ipv4;
    int known_from;
    int expected;
    bit group;
    bit feed;
    bit hdr_event;
    bit short_event;
    bit trunc_event;
    int overruns;
    pf_lookup_t lookups[$];
    bit seq_held;
    int unsigned channel;
    bit [31:0] seq;
    bit [15:0] count;

    function af_cause_t causes();
      af_cause_t c;
      c = '0;
      c.pcs = pcs;
      c.ip_header = ip_header;
      c.length = length;
      c.runt = runt;
      c.giant = giant;
      c.udp_length = udp_length;
      return c;
    endfunction

    // live count after the first count bytes of the frame
    function int remain_after(int count);
      if (!ipv4 || count < known_from) return 0;
      if (expected - count <= 0) return 0;
      if (expected - count > 4095) return 4095;
      return expected - count;
    endfunction
  endclass

  class pf_model;
    af_dp_cfg_t cfg;
    bit [31:0] seq_expected[NUM_CHANNELS];
    bit seq_known[NUM_CHANNELS];
    int seq_gaps;
    int seq_dups;

    function new();
      clear();
      seq_gaps = 0;
      seq_dups = 0;
    endfunction

    function void clear();
      foreach (seq_expected[c]) begin
        seq_expected[c] = '0;
        seq_known[c] = 1'b0;
      end
    endfunction

    static function bit is_tag(bit [15:0] value);
      return value == 16'h8100 || value == 16'h88A8;
    endfunction

    // pcs_at is the frame byte count before the beat marked with a PCS error, or -1
    function pf_result evaluate(bytes_t frame, int pcs_at);
      pf_result r;
      byte unsigned b[$];
      int n;
      int tags;
      bit type_known;
      bit [15:0] ether_type;
      int h;
      r = new();
      n = frame.size();
      r.giant = n > int'(cfg.max_frame);
      if (r.giant) n = int'(cfg.max_frame);
      for (int i = 0; i < n; i++) b.push_back(frame[i]);
      r.kept = n;
      r.pcs = pcs_at >= 0 && pcs_at <= int'(cfg.max_frame);
      r.runt = n < 64;

      // Ethernet and tags
      tags = 0;
      type_known = 0;
      ether_type = '0;
      if (n >= 14) begin
        ether_type = {b[12], b[13]};
        type_known = 1;
        if (is_tag(ether_type)) begin
          tags = 1;
          type_known = n >= 18;
          if (type_known) begin
            ether_type = {b[16], b[17]};
            if (is_tag(ether_type)) begin
              tags = 2;
              type_known = n >= 22;
              if (type_known) ether_type = {b[20], b[21]};
            end
          end
        end
      end
      h = 14 + 4 * tags;
      r.ipv4 = type_known && ether_type == 16'h0800;
      if (!r.ipv4) return r;

      begin
        int version;
        int ihl;
        int total;
        int hdr_len;
        int predicted;
        int pad_max;
        bit pad_ok;
        bit complete;
        bit fragment;
        int protocol;
        bit [31:0] dst;

        version = (n > h) ? b[h] >> 4 : 4;
        ihl = (n > h) ? b[h] & 15 : 5;
        if (n > h && (version != 4 || ihl < 5)) r.ip_header = 1;
        hdr_len = (ihl >= 5) ? 4 * ihl : 20;
        complete = n > h && n >= h + hdr_len;
        total = (n > h + 3) ? {b[h+2], b[h+3]} : 0;
        if (n > h + 3 && ihl >= 5 && total < 4 * ihl) r.ip_header = 1;
        if (complete && ihl >= 5) begin
          int unsigned sum;
          sum = 0;
          for (int i = 0; i < hdr_len; i += 2) sum += {b[h+i], b[h+i+1]};
          while (sum > 16'hFFFF) sum = (sum & 16'hFFFF) + (sum >> 16);
          if (sum != 16'hFFFF) r.ip_header = 1;
        end

        // length prediction
        predicted = h + total + 4;
        r.expected = (predicted < 64) ? 64 : predicted;
        r.known_from = h + 4;
        pad_max = 64 + 4 * tags;
        pad_ok = tags > 0 && predicted < pad_max;
        if (!complete || n <= h + 3) r.length = 1;
        else if (!(n == r.expected || (pad_ok && n >= r.expected && n <= pad_max))) r.length = 1;

        // UDP
        if (n <= h + 9 || version != 4 || ihl < 5) return r;
        fragment = b[h+6][5] || ({b[h+6][4:0], b[h+7]} != 0);
        protocol = b[h+9];
        if (fragment || protocol != 17) return r;
        dst = {b[h+16], b[h+17], b[h+18], b[h+19]};
        begin
          int u;
          bit [15:0] port;
          int udp_len;
          u = h + 4 * ihl;
          if (n <= u + 3) return r;
          port = {b[u+2], b[u+3]};
          for (int g = 0; g < NUM_GROUPS; g++) begin
            if (cfg.group_en[g] && cfg.group_addr[g] == dst && cfg.group_port[g] == port)
              r.group = 1;
          end
          if (n <= u + 5) return r;
          udp_len = {b[u+4], b[u+5]};
          if (udp_len != total - 4 * ihl) r.udp_length = 1;
          r.feed = r.group && !r.udp_length && !r.ip_header;
          if (r.feed) walk(r, b, u + 8, udp_len);
        end
      end
      return r;
    endfunction

    // feed packet header and message walk from frame offset start
    function void walk(pf_result r, bytes_t b, int start, int udp_len);
      int pay_len;
      int avail;
      int s;
      pay_len = (udp_len < 8) ? 0 : ((udp_len - 8 > 4095) ? 4095 : udp_len - 8);
      avail   = b.size() - start;
      if (avail < 0) avail = 0;
      if (avail > pay_len) avail = pay_len;
      if (pay_len < 8) begin
        r.hdr_event = 1;
        return;
      end
      if (avail < 1) return;
      if (b[start] >= NUM_CHANNELS) begin
        r.hdr_event = 1;
        return;
      end
      if (avail >= 8) begin
        r.seq_held = 1;
        r.channel = b[start];
        r.count = {b[start+3], b[start+2]};
        r.seq = {b[start+7], b[start+6], b[start+5], b[start+4]};
      end

      s = 8;
      forever begin
        int len;
        if (s == pay_len) break;
        if (s + 1 == pay_len) begin
          if (avail > s) r.trunc_event = 1;
          break;
        end
        if (avail < s + 2) break;
        len = {b[start+s+1], b[start+s]};
        if (len < 8) begin
          r.short_event = 1;
          break;
        end
        if (s + len > pay_len) begin
          r.trunc_event = 1;
          break;
        end
        if (avail >= s + 3) begin
          int hit;
          hit = -1;
          for (int m = NUM_MSG_TMPL - 1; m >= 0; m--) begin
            if (cfg.msg_en[m] && cfg.msg_type[m] == b[start+s+2]) hit = m;
          end
          if (hit >= 0) begin
            int io;
            int po;
            int qo;
            int fields_end;
            io = cfg.msg_instr_off[hit];
            po = cfg.msg_price_off[hit];
            qo = cfg.msg_qty_off[hit];
            fields_end = io + 4;
            if (po + 8 > fields_end) fields_end = po + 8;
            if (qo + 4 > fields_end) fields_end = qo + 4;
            if (fields_end > len) r.overruns++;
            else if (avail >= s + fields_end) begin
              pf_lookup_t lk;
              for (int i = 0; i < 4; i++) lk.instr[8*i+:8] = b[start+s+io+i];
              for (int i = 0; i < 8; i++) lk.price[8*i+:8] = b[start+s+po+i];
              for (int i = 0; i < 4; i++) lk.qty[8*i+:8] = b[start+s+qo+i];
              lk.set = lk.instr[9:0] ^ lk.instr[19:10] ^ lk.instr[29:20] ^ {8'd0, lk.instr[31:30]};
              lk.last_byte = start + s + fields_end - 1;
              r.lookups.push_back(lk);
            end
          end
        end
        s += len;
      end
    endfunction

    // a pass verdict for the frame
    function void commit(pf_result r);
      bit [31:0] next;
      bit [31:0] diff;
      if (!r.seq_held) return;
      next = r.seq + 32'(r.count);
      if (!seq_known[r.channel]) begin
        seq_known[r.channel] = 1;
        seq_expected[r.channel] = next;
        return;
      end
      diff = r.seq - seq_expected[r.channel];
      if ($signed(diff) > 0) seq_gaps++;
      if ($signed(diff) < 0) seq_dups++;
      if ($signed(next - seq_expected[r.channel]) > 0) seq_expected[r.channel] = next;
    endfunction
  endclass

endpackage
