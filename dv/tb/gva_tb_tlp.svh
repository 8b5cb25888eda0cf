// TLP transaction

typedef enum int {
  TLP_MWR,
  TLP_MRD,
  TLP_CPL,
  TLP_CPL_LOCKED,
  TLP_MSG_POSTED,
  TLP_OTHER_NP,
  TLP_RESERVED
} tlp_class_e;

class gva_tb_tlp;
  bit [7:0] fmt_type;
  bit [2:0] tc;
  bit [2:0] attr;
  bit ep;
  bit [9:0] length;
  bit [15:0] requester_id;
  bit [7:0] tag;
  bit [3:0] first_be;
  bit [3:0] last_be;
  bit [63:0] address;
  bit [15:0] completer_id;
  bit [2:0] status;
  bit bcm;
  bit [11:0] byte_count;
  bit [6:0] lower_addr;
  bit [31:0] payload[$];
  bit [127:0] header;
  bit [2:0] bar;
  bit nullified;
  longint sop_cycle;
  longint eop_cycle;
  longint offer_cycle;
  int beats_seen;

  function int header_dw();
    return fmt_type[5] ? 4 : 3;
  endfunction

  function bit has_data();
    return fmt_type[6];
  endfunction

  function int length_dw();
    return (length == 0) ? 1024 : int'(length);
  endfunction

  function tlp_class_e classify();
    case (fmt_type)
      8'h00, 8'h20: return TLP_MRD;
      8'h40, 8'h60: return TLP_MWR;
      8'h0A, 8'h4A: return TLP_CPL;
      8'h0B, 8'h4B: return TLP_CPL_LOCKED;
      8'h01, 8'h21, 8'h02, 8'h42, 8'h04, 8'h44, 8'h05, 8'h45: return TLP_OTHER_NP;
      8'h4C, 8'h6C, 8'h4D, 8'h6D, 8'h4E, 8'h6E: return TLP_OTHER_NP;
      default: begin
        if (fmt_type[7:3] == 5'b00110 || fmt_type[7:3] == 5'b01110) return TLP_MSG_POSTED;
        return TLP_RESERVED;
      end
    endcase
  endfunction

  // A reserved Fmt/Type takes posted credits
  function bit is_posted();
    tlp_class_e kind = classify();
    return kind == TLP_MWR || kind == TLP_MSG_POSTED || kind == TLP_RESERVED;
  endfunction

  function bit is_np_request();
    tlp_class_e kind = classify();
    return kind == TLP_MRD || kind == TLP_OTHER_NP;
  endfunction

  // Lane of the first payload DW
  function int first_lane();
    tlp_class_e kind = classify();
    if (kind == TLP_CPL || kind == TLP_CPL_LOCKED) return int'(lower_addr[3:2]);
    if (kind == TLP_MSG_POSTED) return 0;
    return int'(address[3:2]);
  endfunction

  // Build header beat from fields
  function void pack();
    bit [31:0] dw[4];
    tlp_class_e kind = classify();
    dw[0] = {fmt_type, 1'b0, tc, 1'b0, attr[2], 2'b00, 1'b0, ep, attr[1:0], 2'b00, length};
    dw[3] = '0;
    if (kind == TLP_CPL || kind == TLP_CPL_LOCKED) begin
      dw[1] = {completer_id, status, bcm, byte_count};
      dw[2] = {requester_id, tag, 1'b0, lower_addr};
    end else begin
      dw[1] = {requester_id, tag, last_be, first_be};
      if (header_dw() == 4) begin
        dw[2] = address[63:32];
        dw[3] = {address[31:2], 2'b00};
      end else begin
        dw[2] = {address[31:2], 2'b00};
      end
    end
    header = {dw[3], dw[2], dw[1], dw[0]};
  endfunction

  // Decode fields from header beat
  function void unpack();
    bit [31:0] dw[4];
    tlp_class_e kind;
    for (int i = 0; i < 4; i++) dw[i] = header[32*i+:32];
    fmt_type = dw[0][31:24];
    tc = dw[0][22:20];
    attr = {dw[0][18], dw[0][13:12]};
    ep = dw[0][14];
    length = dw[0][9:0];
    kind = classify();
    if (kind == TLP_CPL || kind == TLP_CPL_LOCKED) begin
      completer_id = dw[1][31:16];
      status = dw[1][15:13];
      bcm = dw[1][12];
      byte_count = dw[1][11:0];
      requester_id = dw[2][31:16];
      tag = dw[2][15:8];
      lower_addr = dw[2][6:0];
    end else begin
      requester_id = dw[1][31:16];
      tag = dw[1][15:8];
      last_be = dw[1][7:4];
      first_be = dw[1][3:0];
      if (header_dw() == 4) address = {dw[2], dw[3][31:2], 2'b00};
      else address = {32'h0, dw[2][31:2], 2'b00};
    end
  endfunction

  // Split into stream beats
  function void to_beats(ref bit [127:0] data[$]);
    int lane = first_lane();
    int count = payload.size();
    int beats = (count == 0) ? 0 : (lane + count + 3) / 4;
    data.delete();
    data.push_back(header);
    for (int b = 0; b < beats; b++) begin
      bit [127:0] beat = '0;
      for (int l = 0; l < 4; l++) begin
        int index = b * 4 + l - lane;
        if (index >= 0 && index < count) beat[32*l+:32] = payload[index];
      end
      data.push_back(beat);
    end
  endfunction

  // Bytes covered by a request, from its byte enables
  function int request_bytes();
    int len = length_dw();
    int lead;
    int trail;
    if (len == 1) begin
      if (first_be == 0) return 1;
      lead = 0;
      while (!first_be[lead]) lead++;
      trail = 3;
      while (!first_be[trail]) trail--;
      return trail - lead + 1;
    end
    lead = 0;
    while (lead < 4 && !first_be[lead]) lead++;
    trail = 3;
    while (trail >= 0 && !last_be[trail]) trail--;
    return len * 4 - lead - (3 - trail);
  endfunction

  // Offset of the first enabled byte
  function int first_byte_offset();
    int lead = 0;
    if (first_be == 0) return 0;
    while (!first_be[lead]) lead++;
    return lead;
  endfunction

  // Data beats that a payload of some DW count occupies
  function int data_beats(int dwords);
    return (dwords == 0) ? 0 : (first_lane() + dwords + 3) / 4;
  endfunction

  function bit byte_enabled(int dw_index, int byte_lane);
    int len = length_dw();
    if (dw_index == 0) return first_be[byte_lane];
    if (dw_index == len - 1) return last_be[byte_lane];
    return 1'b1;
  endfunction

  function string describe();
    string text;
    tlp_class_e kind = classify();
    if (kind == TLP_CPL || kind == TLP_CPL_LOCKED)
      text = $sformatf(
          "cpl fmt_type=%02h status=%0d len=%0d req=%04h tag=%02h bc=%0d la=%02h cid=%04h ep=%0d",
          fmt_type,
          status,
          length_dw(),
          requester_id,
          tag,
          byte_count,
          lower_addr,
          completer_id,
          ep
      );
    else
      text = $sformatf(
          "req fmt_type=%02h addr=%016h len=%0d req=%04h tag=%02h be=%h/%h tc=%0d attr=%0d ep=%0d bar=%0d",
          fmt_type,
          address,
          length_dw(),
          requester_id,
          tag,
          first_be,
          last_be,
          tc,
          attr,
          ep,
          bar
      );
    return text;
  endfunction
endclass

// Sparse byte memory with a pattern for unwritten bytes
class gva_tb_memory;
  bit [7:0] bytes[bit [63:0]];
  bit [7:0] salt;

  function new(bit [7:0] salt);
    this.salt = salt;
  endfunction

  function bit [7:0] read_byte(bit [63:0] address);
    if (bytes.exists(address)) return bytes[address];
    return address[7:0] ^ address[15:8] ^ address[23:16] ^ address[39:32] ^ salt;
  endfunction

  function void write_byte(bit [63:0] address, bit [7:0] value);
    bytes[address] = value;
  endfunction

  function void clear();
    bytes.delete();
  endfunction
endclass
