`include "alk_defs.vh"

package ingress_model_pkg;

  localparam int NUM_SETS = 512;
  localparam int NUM_WAYS = 4;
  localparam int NUM_FILTERS = 1024;

  typedef byte unsigned bytes_t[];

  typedef struct {
    bit        complete;
    bit [47:0] da;
    bit [47:0] sa;
    bit        has_tag;
    bit [11:0] vid;
    bit [2:0]  pcp;
    bit        dei;
    bit [15:0] etype;
    bit        ptp;
    bit [3:0]  msgtype;
    bit [15:0] seqid;
  } parsed_t;

  typedef struct {
    bit        drop;
    bit [3:0]  reason;
    bit [15:0] mask;
    bit        learn;
  } lookup_t;

  typedef struct {
    bit [63:0] data;
    bit [7:0]  keep;
    bit        last;
    bit        error;
    bit        closing;
  } beat_t;

  class rx_frame;
    byte unsigned        b              [];
    int                  port;
    bit                  mac_err;
    bit                  express;
    bit           [79:0] ts;
    bit           [63:0] tsns;
    bit           [ 3:0] epoch;
    bit                  tsv;
    bit                  runt;
    int                  accepted_beats;
    bit                  aborted;
    int                  seen_bytes;
    bit                  hdr_short;
    bit                  hdr_checked;
    int                  id;
  endclass

  function automatic bit [15:0] get16(const ref byte unsigned b[], input int n, input int pos);
    if (pos + 1 < n) return {b[pos], b[pos+1]};
    return 16'd0;
  endfunction

  // Parses the first n bytes of a frame as the ingress front is specified to.
  function automatic parsed_t parse(const ref byte unsigned b[], input int n,
                                    input bit [11:0] def_vid, input bit [2:0] def_pcp);
    parsed_t r;
    int pay;
    int ihl;
    int udp;
    int q;
    bit [15:0] t;
    bit [15:0] tci;
    r = '{default: 0};
    for (int i = 0; i < 6; i++) begin
      r.da = {r.da[39:0], (i < n) ? b[i] : 8'd0};
      r.sa = {r.sa[39:0], (i + 6 < n) ? b[i+6] : 8'd0};
    end
    t = get16(b, n, 12);
    r.has_tag = (n >= 14) && (t == 16'h8100 || t == 16'h88A8);
    pay = 14;
    tci = 16'd0;
    if (r.has_tag) begin
      tci = get16(b, n, 14);
      pay = 18;
      if (get16(b, n, 16) == 16'h8100) pay = 22;
    end
    r.complete = (n >= pay);
    r.etype = get16(b, n, pay - 2);
    r.pcp = r.has_tag ? tci[15:13] : def_pcp;
    r.dei = r.has_tag ? tci[12] : 1'b0;
    r.vid = (r.has_tag && tci[11:0] != 0) ? tci[11:0] : def_vid;
    if (!r.complete) return r;
    if (r.etype == 16'h88F7) begin
      if (n >= pay + 32 && (b[pay] & 8'h0f) < 4) begin
        r.ptp = 1;
        r.msgtype = b[pay][3:0];
        r.seqid = get16(b, n, pay + 30);
      end
    end else if (r.etype == 16'h0800 && n > pay + 9) begin
      ihl = b[pay] & 8'h0f;
      if ((b[pay] >> 4) == 4 && ihl >= 5 && b[pay+9] == 8'd17 && (get16(
              b, n, pay + 6
          ) & 16'h1fff) == 0) begin
        udp = pay + 4 * ihl;
        q   = udp + 8;
        if (get16(b, n, udp + 2) == 16'd319 && n >= q + 32) begin
          r.ptp = 1;
          r.msgtype = b[q][3:0];
          r.seqid = get16(b, n, q + 30);
        end
      end
    end
    return r;
  endfunction

  // stand-in rules for the lookup result, applied to the header as the stand-in fdb receives it
  function automatic lookup_t lookup_rule(input int port, input int num_ports, input bit [47:0] da,
                                          input bit [47:0] sa, input bit [11:0] vid);
    lookup_t r;
    r = '{default: 0};
    r.mask = ((da[7:0] ^ da[15:8] ^ 8'h5a) | 8'h01) & ((1 << num_ports) - 1);
    r.mask[port] = 1'b0;
    r.learn = !sa[40] && vid != 12'd15;
    if (vid == 12'd13) begin
      r.drop   = 1;
      r.reason = `ALK_DROP_VLAN_UNK;
    end else if (vid == 12'd14) begin
      r.drop   = 1;
      r.reason = `ALK_DROP_NOT_MEMBER;
    end else if (r.mask == 0) begin
      r.drop   = 1;
      r.reason = `ALK_DROP_EMPTY_MASK;
    end
    return r;
  endfunction

  // stream identification hash: bit b of the set is the parity of key bits b, b+9, b+18 and so on,
  // over the key {vid, da}
  function automatic int sid_hash(input bit [47:0] da, input bit [11:0] vid);
    bit [59:0] key;
    bit [ 8:0] set;
    key = {vid, da};
    set = '0;
    for (int i = 0; i < 60; i++) set[i%9] ^= key[i];
    return set;
  endfunction

  // expected beat stream of a complete frame
  function automatic void expect_beats(const ref byte unsigned b[], input bit mac_err,
                                       input int max_len, ref beat_t out[$]);
    int len;
    int beats;
    bit bad;
    beat_t x;
    len   = b.size();
    beats = (len + 7) / 8;
    bad   = mac_err || len < 64 || len > max_len;
    out.delete();
    for (int k = 0; k < beats; k++) begin
      bit last;
      last = (k == beats - 1);
      x = '{default: 0};
      if (8 * k < max_len) begin
        for (int j = 0; j < 8; j++) begin
          if (8 * k + j < len) begin
            x.data[8*j+:8] = b[8*k+j];
            x.keep[j] = 1'b1;
          end
        end
        x.last  = last;
        x.error = last && bad;
        out.push_back(x);
      end else if (last) begin
        x.last = 1;
        x.error = 1;
        x.closing = 1;
        out.push_back(x);
      end
    end
  endfunction

endpackage
