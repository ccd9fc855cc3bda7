// Avalon-MM master BFM with queued commands, the full waitrequestAllowance and a transfer trace

module sec_avmm_master_bfm #(
    parameter int ADDR_W = 14,
    parameter int SEED   = 1
) (
    input  logic              clk,
    input  logic              reset,
    output logic [ADDR_W-1:0] m_address,
    output logic              m_read,
    output logic              m_write,
    output logic [      31:0] m_writedata,
    output logic [       3:0] m_byteenable,
    output logic [       7:0] m_burstcount,
    input  logic              m_waitrequest,
    input  logic [      31:0] m_readdata,
    input  logic              m_readdatavalid,
    input  logic [       1:0] m_response,
    input  logic              m_writeresponsevalid
);

  localparam int ALLOWANCE = 2;
  localparam int MAX_BEATS = 128;

  int unsigned gap_percent = 0;
  bit use_allowance = 1'b1;
  int trace_fd = 0;
  longint unsigned cycle = 0;
  int errors = 0;

  logic [31:0] wdata[0:MAX_BEATS-1];
  logic [3:0] wbe[0:MAX_BEATS-1];
  logic [31:0] rdata[0:MAX_BEATS-1];
  logic [1:0] rresp[0:MAX_BEATS-1];

  typedef struct {
    bit is_read;
    logic [ADDR_W-1:0] addr;
    int count;
    int id;
  } command_t;

  command_t commands[$];
  command_t outstanding[$];
  logic [31:0] beat_data[$];
  logic [3:0] beat_be[$];
  int beats_taken = 0;
  int beats_returned = 0;
  int next_id = 0;
  int unsigned rng = SEED;
  bit presenting = 1'b0;
  int used = 0;

  // Results by command id
  logic [31:0] result_data[int][$];
  logic [1:0] result_resp[int][$];
  bit result_done[int];
  bit result_lost[int];
  longint unsigned taken_cycle[int];

  initial begin
    for (int beat = 0; beat < MAX_BEATS; beat++) wbe[beat] = 4'hF;
    m_read = 1'b0;
    m_write = 1'b0;
    m_address = '0;
    m_writedata = '0;
    m_byteenable = '0;
    m_burstcount = 8'd1;
  end

  function automatic int unsigned next_random();
    rng = $urandom(rng);
    return rng;
  endfunction

  // Drive in mid-cycle, once this cycle's waitrequest is known, and only what
  // the slave must take: before it rises or within the allowance after it.
  always @(negedge clk) begin
    bit can_send;
    bit gap;
    can_send = !reset && (!m_waitrequest || (use_allowance && used < ALLOWANCE));
    gap = (gap_percent != 0) && (next_random() % 100 < gap_percent);
    presenting <= 1'b0;
    m_read <= 1'b0;
    m_write <= 1'b0;
    if (can_send && !gap && commands.size() != 0) begin
      presenting <= 1'b1;
      m_address <= commands[0].addr;
      m_burstcount <= 8'(commands[0].count);
      if (commands[0].is_read) begin
        m_read <= 1'b1;
        m_byteenable <= 4'hF;
      end else begin
        m_write <= 1'b1;
        m_writedata <= beat_data[0];
        m_byteenable <= beat_be[0];
      end
    end
  end

  task automatic drop_all();
    foreach (commands[index]) result_lost[commands[index].id] = 1'b1;
    foreach (outstanding[index]) result_lost[outstanding[index].id] = 1'b1;
    commands.delete();
    outstanding.delete();
    beat_data.delete();
    beat_be.delete();
    beats_taken = 0;
    beats_returned = 0;
  endtask

  always @(posedge clk) begin
    if (reset) begin
      if (commands.size() != 0 || outstanding.size() != 0) drop_all();
      used = 0;
    end else begin
      // Transfer taken
      if (presenting) begin
        if (commands[0].is_read) begin
          outstanding.push_back(commands[0]);
          taken_cycle[commands[0].id] = cycle;
          if (trace_fd != 0)
            $fwrite(trace_fd, "D %0d %h %h\n", cycle, commands[0].addr, 8'(commands[0].count));
          void'(commands.pop_front());
        end else begin
          if (beats_taken == 0) begin
            outstanding.push_back(commands[0]);
            if (trace_fd != 0) $fwrite(trace_fd, "W %0d %h\n", cycle, 8'(commands[0].count));
          end
          taken_cycle[commands[0].id] = cycle;
          // The cycle is the count of rising edges before the one that took the beat
          if (trace_fd != 0)
            $fwrite(
                trace_fd,
                "C %0d %h %h %h\n",
                cycle,
                ADDR_W'(commands[0].addr + beats_taken),
                beat_data[0],
                beat_be[0]
            );
          void'(beat_data.pop_front());
          void'(beat_be.pop_front());
          beats_taken++;
          if (beats_taken == commands[0].count) begin
            void'(commands.pop_front());
            beats_taken = 0;
          end
        end
      end
      used = m_waitrequest ? used + int'(presenting) : 0;

      // Responses, in command order
      if (m_readdatavalid) begin
        if (trace_fd != 0) $fwrite(trace_fd, "V %0d\n", cycle);
        if (outstanding.size() == 0 || !outstanding[0].is_read) begin
          errors++;
          $error("bfm: read beat with no read command at its turn");
        end else begin
          if (trace_fd != 0)
            $fwrite(
                trace_fd,
                "L %0d %h %h %0d\n",
                cycle,
                ADDR_W'(outstanding[0].addr + beats_returned),
                m_readdata,
                m_response
            );
          result_data[outstanding[0].id].push_back(m_readdata);
          result_resp[outstanding[0].id].push_back(m_response);
          beats_returned++;
          if (beats_returned == outstanding[0].count) begin
            result_done[outstanding[0].id] = 1'b1;
            void'(outstanding.pop_front());
            beats_returned = 0;
          end
        end
      end
      if (m_writeresponsevalid) begin
        if (trace_fd != 0) $fwrite(trace_fd, "A %0d %0d\n", cycle, m_response);
        if (outstanding.size() == 0 || outstanding[0].is_read || beats_returned != 0) begin
          errors++;
          $error("bfm: write response with no write command at its turn");
        end else begin
          result_resp[outstanding[0].id].push_back(m_response);
          result_done[outstanding[0].id] = 1'b1;
          void'(outstanding.pop_front());
        end
      end
    end
    cycle <= cycle + 1;
  end

  // Non-blocking issue
  task automatic issue_read(input logic [ADDR_W-1:0] addr, input int count, output int id);
    command_t command;
    id = next_id++;
    command.is_read = 1'b1;
    command.addr = addr;
    command.count = count;
    command.id = id;
    commands.push_back(command);
  endtask

  task automatic issue_write(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                             input logic [3:0] be, output int id);
    command_t command;
    id = next_id++;
    command.is_read = 1'b0;
    command.addr = addr;
    command.count = 1;
    command.id = id;
    beat_data.push_back(data);
    beat_be.push_back(be);
    commands.push_back(command);
  endtask

  task automatic issue_write_burst(input logic [ADDR_W-1:0] addr, input int count, output int id);
    command_t command;
    id = next_id++;
    command.is_read = 1'b0;
    command.addr = addr;
    command.count = count;
    command.id = id;
    for (int beat = 0; beat < count; beat++) begin
      beat_data.push_back(wdata[beat]);
      beat_be.push_back(wbe[beat]);
    end
    commands.push_back(command);
  endtask

  function automatic bit is_done(int id);
    return result_done.exists(id) || result_lost.exists(id);
  endfunction

  function automatic bit is_lost(int id);
    return result_lost.exists(id);
  endfunction

  task automatic wait_done(input int id);
    while (!is_done(id)) @(posedge clk);
  endtask

  task automatic wait_idle();
    while (commands.size() != 0 || outstanding.size() != 0) @(posedge clk);
  endtask

  function automatic int in_flight();
    return commands.size() + outstanding.size();
  endfunction

  // Blocking access
  task automatic write(input logic [ADDR_W-1:0] addr, input logic [31:0] data, input logic [3:0] be,
                       output logic [1:0] resp);
    int id;
    issue_write(addr, data, be, id);
    wait_done(id);
    resp = is_lost(id) ? 2'bxx : result_resp[id][0];
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    int id;
    issue_read(addr, 1, id);
    wait_done(id);
    data = is_lost(id) ? 'x : result_data[id][0];
    resp = is_lost(id) ? 2'bxx : result_resp[id][0];
  endtask

  task automatic write_burst(input logic [ADDR_W-1:0] addr, input int count,
                             output logic [1:0] resp);
    int id;
    issue_write_burst(addr, count, id);
    wait_done(id);
    resp = is_lost(id) ? 2'bxx : result_resp[id][0];
  endtask

  task automatic read_burst(input logic [ADDR_W-1:0] addr, input int count);
    int id;
    issue_read(addr, count, id);
    wait_done(id);
    for (int beat = 0; beat < count; beat++) begin
      rdata[beat] = is_lost(id) ? 'x : result_data[id][beat];
      rresp[beat] = is_lost(id) ? 2'bxx : result_resp[id][beat];
    end
  endtask

endmodule
