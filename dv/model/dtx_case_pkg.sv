// Test case file readers

package dtx_case_pkg;

  import dtx_pkg::*;
  import dtx_pipe_model_pkg::*;

  // One line of a program file
  typedef enum int {
    LINE_CFG,
    LINE_TOKEN,
    LINE_REG
  } line_kind_e;

  typedef struct {
    line_kind_e            kind;
    bit                    bank;
    int                    target;
    int                    stage;
    int                    index;
    logic [CFG_DATA_W-1:0] data;
    token_t                token;
    logic [15:0]           address;
    logic [31:0]           value;
  } program_line_t;

  class dtx_program;
    string name;
    program_line_t lines[$];

    // Read a program file, returning 0 when it cannot be opened
    function bit load(string path);
      int handle;
      string text;
      handle = $fopen(path, "r");
      if (handle == 0) return 1'b0;
      name = path;
      while ($fgets(
          text, handle
      ) != 0) begin
        program_line_t line;
        int bank;
        int op;
        int tag;
        logic [TOKEN_ADDR_W-1:0] address;
        logic [TOKEN_DATA_W-1:0] token_data;
        if (text.len() < 4 || text.substr(0, 0) == "#") continue;
        line.kind = LINE_CFG;
        line.bank = 1'b0;
        line.target = 0;
        line.stage = 0;
        line.index = 0;
        line.data = '0;
        line.token = '0;
        line.address = '0;
        line.value = '0;
        if (text.substr(0, 2) == "cfg") begin
          void'($sscanf(
              text, "cfg %d %d %d %d %h", bank, line.target, line.stage, line.index, line.data
          ));
          line.kind = LINE_CFG;
          line.bank = bank[0];
        end else if (text.substr(0, 2) == "tok") begin
          void'($sscanf(text, "tok %d %d %d %h %h", line.stage, op, tag, address, token_data));
          line.kind = LINE_TOKEN;
          line.token.stage = stage_t'(line.stage);
          line.token.op = token_op_e'(op);
          line.token.tag = 8'(tag);
          line.token.addr = address;
          line.token.data = token_data;
        end else if (text.substr(0, 2) == "reg") begin
          void'($sscanf(text, "reg %h %h", line.address, line.value));
          line.kind = LINE_REG;
        end else begin
          continue;
        end
        lines.push_back(line);
      end
      $fclose(handle);
      return 1'b1;
    endfunction
  endclass

  // Read a packet file into frames of one source
  function automatic bit load_packets(string path, ref dtx_packet packets[$]);
    int handle;
    string text;
    handle = $fopen(path, "r");
    if (handle == 0) return 1'b0;
    while ($fgets(
        text, handle
    ) != 0) begin
      string name;
      string hex;
      byte_queue_t data;
      dtx_packet packet;
      if (text.len() < 4 || text.substr(0, 2) != "pkt") continue;
      void'($sscanf(text, "pkt %s %s", name, hex));
      for (int i = 0; i + 1 < hex.len(); i += 2) begin
        data.push_back(8'(hex.substr(i, i + 1).atohex()));
      end
      packet = new(0, data, 1'b0, 1'b0, name);
      packets.push_back(packet);
    end
    $fclose(handle);
    return 1'b1;
  endfunction

  // Write bytes as hex
  function automatic string to_hex(byte_queue_t data);
    string text;
    text = "";
    foreach (data[i]) text = {text, $sformatf("%02x", data[i])};
    return text;
  endfunction

endpackage
