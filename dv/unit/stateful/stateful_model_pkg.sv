// Serial reference model of the stateful memory

package stateful_model_pkg;
  import dtx_pkg::*;

  localparam int unsigned REG_ENTRIES = 4096;
  localparam int unsigned METER_ENTRIES = 1024;
  localparam int unsigned FRAC_W = 16;

  // Meter entry fields and their token data positions
  typedef struct {
    bit [23:0] cir;
    bit [23:0] pir;
    bit [23:0] cbs;
    bit [23:0] pbs;
    bit [39:0] tc;
    bit [39:0] tp;
    bit [31:0] last;
  } meter_t;

  function automatic bit [255:0] meter_pack(meter_t m);
    bit [255:0] data;
    data = '0;
    data[23:0] = m.cir;
    data[47:24] = m.pir;
    data[71:48] = m.cbs;
    data[95:72] = m.pbs;
    data[135:96] = m.tc;
    data[175:136] = m.tp;
    data[207:176] = m.last;
    return data;
  endfunction

  function automatic meter_t meter_unpack(bit [255:0] data);
    meter_t m;
    m.cir  = data[23:0];
    m.pir  = data[47:24];
    m.cbs  = data[71:48];
    m.pbs  = data[95:72];
    m.tc   = data[135:96];
    m.tp   = data[175:136];
    m.last = data[207:176];
    return m;
  endfunction

  class stateful_model;
    bit [63:0] regs[REG_ENTRIES];
    bit [63:0] packets[REG_ENTRIES];
    bit [63:0] bytes[REG_ENTRIES];
    meter_t meters[METER_ENTRIES];
    int colors_seen[3];

    function new();
      clear();
    endfunction

    function void clear();
      meter_t zero;
      zero = '{default: '0};
      foreach (regs[i]) begin
        regs[i] = '0;
        packets[i] = '0;
        bytes[i] = '0;
      end
      foreach (meters[i]) meters[i] = zero;
    endfunction

    // RFC 2698 section 3: refill both buckets for the elapsed time, then
    // test the peak bucket first and the committed bucket second
    function bit [1:0] meter(int index, bit [31:0] now, bit [15:0] length, bit aware,
                             bit [1:0] color_in);
      meter_t m;
      bit [31:0] elapsed;
      bit [127:0] tc;
      bit [127:0] tp;
      bit [127:0] cbs;
      bit [127:0] pbs;
      bit [127:0] size;
      bit [1:0] color;
      m = meters[index];
      elapsed = now - m.last;
      cbs = 128'(m.cbs) << FRAC_W;
      pbs = 128'(m.pbs) << FRAC_W;
      tc = 128'(m.tc) + 128'(m.cir) * 128'(elapsed);
      tp = 128'(m.tp) + 128'(m.pir) * 128'(elapsed);
      if (tc > cbs) tc = cbs;
      if (tp > pbs) tp = pbs;
      size = 128'(length) << FRAC_W;
      if ((aware && (color_in == 2'd2 || color_in == 2'd3)) || tp < size) begin
        color = 2'd2;
      end else if ((aware && color_in == 2'd1) || tc < size) begin
        color = 2'd1;
        tp -= size;
      end else begin
        color = 2'd0;
        tp -= size;
        tc -= size;
      end
      m.tc = tc[39:0];
      m.tp = tp[39:0];
      m.last = now;
      meters[index] = m;
      colors_seen[color]++;
      return color;
    endfunction

    // Execute one packet and return its result
    function bit [63:0] packet(int unsigned index, sf_op_e op, bit [63:0] operand,
                               bit [15:0] length, bit [31:0] now);
      int unsigned r;
      int unsigned m;
      r = index % REG_ENTRIES;
      m = index % METER_ENTRIES;
      case (op)
        SF_REG_READ: return regs[r];
        SF_REG_WRITE: begin
          regs[r] = operand;
          return regs[r];
        end
        SF_REG_ADD: begin
          regs[r] = regs[r] + operand;
          return regs[r];
        end
        SF_REG_MIN: begin
          if (operand < regs[r]) regs[r] = operand;
          return regs[r];
        end
        SF_REG_MAX: begin
          if (operand > regs[r]) regs[r] = operand;
          return regs[r];
        end
        SF_REG_CWRITE: begin
          if (regs[r] == 0) regs[r] = operand;
          return regs[r];
        end
        SF_COUNT: begin
          packets[r] = packets[r] + 1;
          bytes[r]   = bytes[r] + 64'(length);
          return packets[r];
        end
        SF_METER: return 64'(meter(m, now, length, 1'b0, operand[1:0]));
        SF_METER_AWARE: return 64'(meter(m, now, length, 1'b1, operand[1:0]));
        default: return '0;
      endcase
    endfunction

    // Apply a token; reads return their data
    function bit token(token_op_e op, bit [23:0] addr, bit [255:0] data, output bit [255:0] read);
      int unsigned r;
      int unsigned m;
      r = addr % REG_ENTRIES;
      m = addr % METER_ENTRIES;
      read = '0;
      case (op)
        TOK_REG_WRITE: regs[r] = data[63:0];
        TOK_COUNTER_WRITE: begin
          packets[r] = data[127:64];
          bytes[r]   = data[63:0];
        end
        TOK_METER_WRITE: meters[m] = meter_unpack(data);
        TOK_REG_READ: begin
          read = 256'(regs[r]);
          return 1'b1;
        end
        TOK_COUNTER_READ: begin
          read = 256'({packets[r], bytes[r]});
          return 1'b1;
        end
        TOK_METER_READ: begin
          read = meter_pack(meters[m]);
          return 1'b1;
        end
        default: ;
      endcase
      return 1'b0;
    endfunction
  endclass

endpackage
