  localparam int Rams = 15;
  localparam int RamReceive = 0;
  localparam int RamIngress = 4;
  localparam int RamManagerIn = 12;
  localparam int RamManagerResponse = 13;
  localparam int MaxWords = 128;
  localparam int MaxWidth = 512;

  // write and read ports of every tracked ram, taken from the wrapper ports
  logic [1:0][Rams-1:0] wr_en;
  logic [1:0][Rams-1:0][7:0] wr_addr;
  logic [1:0][Rams-1:0] rd_en;
  logic [1:0][Rams-1:0][7:0] rd_addr;
  int word_count[2][Rams];
  int word_width[2][Rams];

  // a word is pending from its write until the next read of its address
  bit pending[2][Rams][MaxWords];
  longint serial[2][Rams][MaxWords];
  int reads[2][Rams][MaxWords];
  longint writes[2][Rams];

  event flip_go;
  int flip_die;
  int flip_ram;
  int flip_address;
  logic [MaxWidth-1:0] flip_mask;

  // the caller waits for a falling edge, so the flip lands between two writes of the design
  task automatic flip(input int die, input int ram, input int address,
                      input logic [MaxWidth-1:0] mask);
    flip_die = die;
    flip_ram = ram;
    flip_address = address;
    flip_mask = mask;
    ->flip_go;
    #1;
  endtask

  function automatic int newest_pending(input int die, input int ram);
    int address;
    address = -1;
    for (int a = 0; a < word_count[die][ram]; a++)
      if (pending[die][ram][a] && (address < 0 || serial[die][ram][a] > serial[die][ram][address]))
        address = a;
    return address;
  endfunction

  function automatic int pending_words(input int die, input int ram);
    int count;
    count = 0;
    for (int a = 0; a < word_count[die][ram]; a++) count += int'(pending[die][ram][a]);
    return count;
  endfunction

  // the ports are sampled on the falling edge and take effect on the next rising edge
  for (genvar d = 0; d < 2; d++) begin : g_track
    logic [Rams-1:0] write_next;
    logic [Rams-1:0][7:0] write_address;
    logic [Rams-1:0] read_next;
    logic [Rams-1:0][7:0] read_address;

    initial writes[d] = '{default: 0};

    always @(negedge g_die[d].u_dut.clk) begin
      for (int r = 0; r < Rams; r++) begin
        write_next[r] = g_die[d].u_dut.rst_n === 1'b1 && word_count[d][r] != 0 &&
            wr_en[d][r] === 1'b1;
        read_next[r] = g_die[d].u_dut.rst_n === 1'b1 && word_count[d][r] != 0 &&
            rd_en[d][r] === 1'b1;
        write_address[r] = wr_addr[d][r];
        read_address[r] = rd_addr[d][r];
      end
    end

    always @(posedge g_die[d].u_dut.clk) begin
      for (int r = 0; r < Rams; r++) begin
        if (read_next[r] && int'(read_address[r]) < MaxWords) begin
          pending[d][r][read_address[r]] = 1'b0;
          reads[d][r][read_address[r]]++;
        end
        if (write_next[r] && int'(write_address[r]) < MaxWords) begin
          pending[d][r][write_address[r]] = 1'b1;
          serial[d][r][write_address[r]] = writes[d][r];
          writes[d][r]++;
        end
      end
    end
  end

`define TB_ECC_RAM(DIE, RAM, PATH) \
  assign wr_en[DIE][RAM] = PATH.wr_en; \
  assign wr_addr[DIE][RAM] = 8'(PATH.wr_addr); \
  assign rd_en[DIE][RAM] = PATH.rd_en; \
  assign rd_addr[DIE][RAM] = 8'(PATH.rd_addr); \
  initial begin \
    word_count[DIE][RAM] = $size(PATH.g_model.memory_q); \
    word_width[DIE][RAM] = $bits(PATH.g_model.memory_q[0]); \
  end \
  always @(flip_go) begin \
    if (flip_die == DIE && flip_ram == RAM) \
      for (int k = 0; k < word_width[DIE][RAM]; k++) \
        if (flip_mask[k]) \
          PATH.g_model.memory_q[flip_address][k] = ~PATH.g_model.memory_q[flip_address][k]; \
  end

`define TB_ECC_ABSENT(DIE, RAM) \
  assign wr_en[DIE][RAM] = 1'b0; \
  assign wr_addr[DIE][RAM] = '0; \
  assign rd_en[DIE][RAM] = 1'b0; \
  assign rd_addr[DIE][RAM] = '0; \
  initial begin \
    word_count[DIE][RAM] = 0; \
    word_width[DIE][RAM] = 0; \
  end

  for (genvar d = 0; d < 2; d++) begin : g_receive
    for (genvar v = 0; v < 4; v++) begin : g_vc
      `TB_ECC_RAM(d, RamReceive + v, g_die[d].u_dut.u_link_core.g_vc_buffer[v].u_rx_vc_buffer.u_ram)
    end
  end
