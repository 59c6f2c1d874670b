module dj_ram_1r1w_check #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter bit WRITE_MASK = 1'b1,
    parameter string USERS = "",
    parameter int unsigned RANDOM_CYCLES = 4000
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // Macro row size of the tiling, used only to aim reads at alternating rows. A wrong value
  // weakens the stimulus but cannot make a check pass.
  localparam int unsigned ROW_WORDS = (!WRITE_MASK && DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 :
                                      (DEPTH <= 512) ? 512 : 1024;
  localparam int unsigned ROWS = (DEPTH + ROW_WORDS - 1) / ROW_WORDS;
  localparam bit EXPECT_MACRO = (DEPTH * WIDTH > 4096);

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [ADDR_W-1:0] addr_t;

  typedef struct {
    logic  read;
    addr_t read_addr;
    logic  write;
    addr_t write_addr;
    logic  full;
  } operation_t;

  string       name;
  logic        re;
  addr_t       raddr;
  word_t       rdata;
  logic        we;
  addr_t       waddr;
  word_t       wdata;
  word_t       wmask;

  operation_t  operations     [$];
  addr_t       planned_write;
  logic        planned_write_valid;

  word_t       model          [DEPTH];
  logic        pending_valid  [2];
  word_t       pending_data   [2];
  addr_t       pending_addr   [2];
  logic        read_seen;
  word_t       held;
  addr_t       last_write;
  logic        last_write_valid;
  int          last_row;
  int unsigned reads;
  int unsigned holds;
  int unsigned writes;
  int unsigned masked_writes;
  int unsigned row_changes;
  int unsigned same_word_reads;

  dj_ram_1r1w #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .WRITE_MASK(WRITE_MASK)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .wmask_i(wmask)
  );

  function automatic word_t random_word();
    word_t result = '0;
    for (int unsigned index = 0; index < (WIDTH + 31) / 32; index++) begin
      result = (result << 32) | word_t'($urandom);
    end
    return result;
  endfunction

  function automatic logic full_mask();
    return !WRITE_MASK || $urandom_range(9) == 0;
  endfunction

  function automatic addr_t random_addr();
    return addr_t'($urandom_range(DEPTH - 1));
  endfunction

  function automatic addr_t row_addr(input int unsigned row);
    int unsigned first = row * ROW_WORDS;
    int unsigned last = (first + ROW_WORDS < DEPTH) ? first + ROW_WORDS - 1 : DEPTH - 1;
    return addr_t'($urandom_range(last, first));
  endfunction

  // stimulus plan, one entry per cycle; a disabled port gets random address and data
  function automatic void plan(input logic read, input addr_t read_addr, input logic write,
                               input addr_t write_addr, input logic full);
    operations.push_back('{read, read ? read_addr : random_addr(), write,
                           write ? write_addr : random_addr(), full});
    planned_write_valid = write;
    planned_write = write_addr;
  endfunction

  function automatic void plan_idle(input int unsigned cycles);
    repeat (cycles) begin
      plan(1'b0, '0, 1'b0, '0, 1'b0);
    end
  endfunction

  function automatic void plan_all();
    addr_t read_addr;
    addr_t write_addr;
    logic  read;
    logic  write;
    addr_t offset;
    addr_t base  [ROWS];

    planned_write_valid = 1'b0;

    // fill, reading the word written one cycle before
    for (int unsigned word = 0; word < DEPTH; word++) begin
      plan(word > 0, addr_t'(word - 1), 1'b1, addr_t'(word), 1'b1);
    end
    plan_idle(3);

    // random traffic with idle runs and reads of the word just written
    for (int unsigned cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      if ($urandom_range(19) == 0) begin
        plan_idle($urandom_range(8, 1));
        continue;
      end
      read       = $urandom_range(9) < 7;
      write      = $urandom_range(9) < 6;
      write_addr = random_addr();
      if (planned_write_valid && $urandom_range(3) == 0) begin
        read_addr = planned_write;
      end else begin
        read_addr = random_addr();
      end
      if (read && write && read_addr == write_addr) begin
        write = 1'b0;
      end
      plan(read, read_addr, write, write_addr, full_mask());
    end
    plan_idle(3);

    // the same word offset in every macro row, written apart and read back to back
    if (ROWS > 1) begin
      for (int unsigned round = 0; round < 64; round++) begin
        offset = addr_t'($urandom_range((DEPTH - 1) % ROW_WORDS));
        for (int unsigned row = 0; row < ROWS; row++) begin
          base[row] = addr_t'(row * ROW_WORDS) + offset;
          plan(1'b0, '0, 1'b1, base[row], full_mask());
        end
        for (int unsigned pass = 0; pass < 2 * ROWS; pass++) begin
          plan(1'b1, base[pass%ROWS], 1'b0, '0, 1'b0);
        end
        plan_idle($urandom_range(1));
      end
      for (int unsigned cycle = 0; cycle < 1000; cycle++) begin
        read_addr  = row_addr(cycle % ROWS);
        write_addr = row_addr($urandom_range(ROWS - 1));
        write      = $urandom_range(1) == 1 && write_addr != read_addr;
        plan(1'b1, read_addr, write, write_addr, full_mask());
      end
    end
    plan_idle(4);
  endfunction

  // compare after the edge that loads the output
  task automatic check_output();
    if (pending_valid[1]) begin
      reads++;
      if (rdata !== pending_data[1]) begin
        errors_o++;
        if (errors_o <= 10) begin
          $display("%s: read of word %0d got %h expected %h", name, pending_addr[1], rdata,
                   pending_data[1]);
        end
      end
      read_seen = 1'b1;
    end else if (read_seen) begin
      holds++;
      if (rdata !== held) begin
        errors_o++;
        if (errors_o <= 10) begin
          $display("%s: output changed without a read, %h to %h", name, held, rdata);
        end
      end
    end
    held = rdata;
  endtask

  // one cycle, inputs applied at the falling edge
  task automatic apply(input operation_t operation);
    re    = operation.read;
    raddr = operation.read_addr;
    we    = operation.write;
    waddr = operation.write_addr;
    wdata = random_word();
    wmask = operation.full ? '1 : random_word();

    pending_valid[1] = pending_valid[0];
    pending_data[1]  = pending_data[0];
    pending_addr[1]  = pending_addr[0];
    pending_valid[0] = operation.read;
    pending_data[0]  = model[operation.read_addr];
    pending_addr[0]  = operation.read_addr;

    if (operation.read) begin
      if (last_write_valid && operation.read_addr == last_write) begin
        same_word_reads++;
      end
      if (last_row >= 0 && int'(operation.read_addr) / ROW_WORDS != last_row) begin
        row_changes++;
      end
      last_row = int'(operation.read_addr) / ROW_WORDS;
    end else begin
      last_row = -1;
    end

    last_write_valid = operation.write;
    if (operation.write) begin
      last_write = operation.write_addr;
      model[operation.write_addr] = (model[operation.write_addr] & ~wmask) |
                                    (wdata & wmask);
      writes++;
      if (wmask != '1) begin
        masked_writes++;
      end
    end

    @(negedge clk_i);
    check_output();
  endtask

  initial begin
    name = $sformatf("ram-%0dx%0d-1r1w", DEPTH, WIDTH);
    if (WRITE_MASK) begin
      name = {name, "-mask"};
    end
    $display("LIST 1r1w %0d %0d %0d %s", DEPTH, WIDTH, WRITE_MASK, USERS);
    done_o           = 1'b0;
    errors_o         = 0;
    reads            = 0;
    holds            = 0;
    writes           = 0;
    masked_writes    = 0;
    row_changes      = 0;
    same_word_reads  = 0;
    read_seen        = 1'b0;
    last_write_valid = 1'b0;
    last_row         = -1;
    pending_valid    = '{1'b0, 1'b0};
    re               = 1'b0;
    we               = 1'b0;
    raddr            = '0;
    waddr            = '0;
    wdata            = '0;
    wmask            = '1;
    plan_all();

    @(posedge rst_ni);
    @(negedge clk_i);
    foreach (operations[index]) begin
      apply(operations[index]);
    end

    if (u_ram.USE_MACRO != EXPECT_MACRO) begin
      errors_o++;
      $display("%s: the wrapper took the %s branch", name, u_ram.USE_MACRO ? "macro" : "flop");
    end
    if (reads < DEPTH || holds == 0 || same_word_reads == 0 ||
        (WRITE_MASK && masked_writes == 0) || (ROWS > 1 && row_changes < 1000)) begin
      errors_o++;
      $display("%s: stimulus fell short", name);
    end
    $display("CHECK %s %s (%s, %0d rows, %0d reads, %0d writes, %0d masked, %0d holds, %0d row changes, %0d errors)",
             name, errors_o == 0 ? "PASS" : "FAIL", u_ram.USE_MACRO ? "macros" : "flops", ROWS,
             reads, writes, masked_writes, holds, row_changes, errors_o);
    done_o = 1'b1;
  end

endmodule
