// Common registers
module gva_svc_regs
  import gva_pkg::*;
  import gva_svc_pkg::*;
  import gva_seal_pkg::*;
#(
    parameter bit SIDE_IS_HOST = 1'b0,
    // Same names as the package sizes, so that the formal builds can shrink them
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    parameter int unsigned NUM_HOLD_BUFFERS = gva_pkg::NUM_HOLD_BUFFERS
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic               access_write_valid,
    input  svc_access_t        access,
    output logic        [31:0] regs_read_data,

    // Other side
    output logic             [NUM_DOORBELLS-1:0] svc_peer_doorbell_ring,
    input  logic             [NUM_DOORBELLS-1:0] peer_svc_doorbell_ring,
    input  logic             [ NUM_MESSAGES-1:0] message_arrived,
    input  gva_link_status_t                     peer_svc_status,

    // Logged header, read one cycle after the request
    input  logic        error_header_read,
    output logic [31:0] error_header_rdata,

    // Error logs, earlier stage first
    input gva_error_log_t rxp_svc_error,
    input gva_error_log_t seal_svc_error,
    input gva_error_log_t npt_svc_error,

    // Sealed-path events, side E only
    input gva_sec_events_t sec_svc_events,

    // Interrupt sources
    output logic [NUM_IRQ_SOURCES-1:0]               regs_irq_raise,
    output logic [NUM_IRQ_SOURCES-1:0][VECTOR_W-1:0] regs_irq_vector
);

  logic [31:0] write_mask;
  logic        write_ring;
  logic        write_doorbell_status;
  logic        write_doorbell_mask;
  logic        write_message_status;
  logic        write_message_mask;
  logic        write_link_event;
  logic        write_link_event_mask;
  logic        write_first_error;
  logic        write_error_mask;
  logic        write_seal_event;
  logic        write_seal_event_mask;
  logic        write_vector          [NUM_IRQ_SOURCES];

  // Decode writes
  assign write_mask = byte_mask(access.byte_enable);
  assign write_ring = access_write_valid && (access.offset == OFFSET_DOORBELL_RING);
  assign write_doorbell_status = access_write_valid && (access.offset == OFFSET_DOORBELL_STATUS);
  assign write_doorbell_mask = access_write_valid && (access.offset == OFFSET_DOORBELL_MASK);
  assign write_message_status = access_write_valid && (access.offset == OFFSET_MESSAGE_STATUS);
  assign write_message_mask = access_write_valid && (access.offset == OFFSET_MESSAGE_MASK);
  assign write_link_event = access_write_valid && (access.offset == OFFSET_LINK_EVENT);
  assign write_link_event_mask = access_write_valid && (access.offset == OFFSET_LINK_EVENT_MASK);
  assign write_first_error = access_write_valid && (access.offset == OFFSET_FIRST_ERROR);
  assign write_error_mask = access_write_valid && (access.offset == OFFSET_ERROR_MASK);
  assign write_vector[IRQ_DOORBELL] = access_write_valid && (access.offset == OFFSET_VECTOR_DOORBELL);
  assign write_vector[IRQ_MESSAGE] = access_write_valid && (access.offset == OFFSET_VECTOR_MESSAGE);
  assign write_vector[IRQ_LINK] = access_write_valid && (access.offset == OFFSET_VECTOR_LINK);
  assign write_vector[IRQ_ERROR] = access_write_valid && (access.offset == OFFSET_VECTOR_ERROR);

  // Sealed-path interrupt registers exist on side E only
  assign write_vector[IRQ_SEAL] = !SIDE_IS_HOST && access_write_valid &&
      (access.offset == OFFSET_VECTOR_SEAL);
  assign write_seal_event = !SIDE_IS_HOST && access_write_valid &&
      (access.offset == OFFSET_SEAL_EVENT);
  assign write_seal_event_mask = !SIDE_IS_HOST && access_write_valid &&
      (access.offset == OFFSET_SEAL_EVENT_MASK);

  // Doorbells
  logic [NUM_DOORBELLS-1:0] doorbell_status_q;
  logic [NUM_DOORBELLS-1:0] doorbell_mask_q;
  logic [NUM_DOORBELLS-1:0] doorbell_clear;
  logic [NUM_DOORBELLS-1:0] doorbell_mask_next;

  assign svc_peer_doorbell_ring = write_ring ? (access.data & write_mask) : '0;
  assign doorbell_clear = write_doorbell_status ? (access.data & write_mask) : '0;
  assign doorbell_mask_next = merge_bytes(doorbell_mask_q, access.data, access.byte_enable);

  gva_svc_gated_reg #(
      .WIDTH(NUM_DOORBELLS)
  ) u_doorbell_status (
      .clk(clk),
      .rst_n(rst_n),
      .enable(write_doorbell_status || (peer_svc_doorbell_ring != '0)),
      .d((doorbell_status_q & ~doorbell_clear) | peer_svc_doorbell_ring),
      .q(doorbell_status_q)
  );

  // Hold the mask by bytes, so that a write needs no merge
  for (
      genvar byte_index = 0; byte_index < NUM_DOORBELLS / 8; byte_index++
  ) begin : gen_doorbell_mask
    gva_svc_gated_reg #(
        .WIDTH(8),
        .RESET_VALUE(DOORBELL_MASK_RESET[8*byte_index+:8])
    ) u_byte (
        .clk(clk),
        .rst_n(rst_n),
        .enable(write_doorbell_mask && access.byte_enable[byte_index]),
        .d(access.data[8*byte_index+:8]),
        .q(doorbell_mask_q[8*byte_index+:8])
    );
  end

  // Raise on a ring or on unmasking a set bit
  assign regs_irq_raise[IRQ_DOORBELL] =
      ((peer_svc_doorbell_ring & ~doorbell_mask_q) != '0) ||
      (write_doorbell_mask && ((doorbell_mask_q & ~doorbell_mask_next & doorbell_status_q) != '0));

  // Message status
  logic [NUM_MESSAGES-1:0] message_status_q;
  logic [NUM_MESSAGES-1:0] message_mask_q;
  logic [NUM_MESSAGES-1:0] message_clear;
  logic [NUM_MESSAGES-1:0] message_mask_next;

  assign message_clear = write_message_status ? access.data[NUM_MESSAGES-1:0] & write_mask[NUM_MESSAGES-1:0] : '0;
  assign message_mask_next = write_mask[NUM_MESSAGES-1:0] & access.data[NUM_MESSAGES-1:0] |
      ~write_mask[NUM_MESSAGES-1:0] & message_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      message_status_q <= '0;
    end else if (write_message_status || (message_arrived != '0)) begin
      message_status_q <= (message_status_q & ~message_clear) | message_arrived;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      message_mask_q <= '1;
    end else if (write_message_mask) begin
      message_mask_q <= message_mask_next;
    end
  end

  assign regs_irq_raise[IRQ_MESSAGE] =
      ((message_arrived & ~message_mask_q) != '0) ||
      (write_message_mask && ((message_mask_q & ~message_mask_next & message_status_q) != '0));

  // Link events of the other side
  localparam int unsigned LINK_EVENT_W = 2;
  localparam int unsigned LINK_WENT_DOWN = 0;
  localparam int unsigned LINK_CAME_UP = 1;

  logic                    peer_link_up_q;
  logic [LINK_EVENT_W-1:0] link_event_q;
  logic [LINK_EVENT_W-1:0] link_event_mask_q;
  logic [LINK_EVENT_W-1:0] link_event_set;
  logic [LINK_EVENT_W-1:0] link_event_clear;
  logic [LINK_EVENT_W-1:0] link_event_mask_next;

  assign link_event_set[LINK_WENT_DOWN] = peer_link_up_q && !peer_svc_status.link_up;
  assign link_event_set[LINK_CAME_UP] = !peer_link_up_q && peer_svc_status.link_up;
  assign link_event_clear = write_link_event ? access.data[LINK_EVENT_W-1:0] & write_mask[LINK_EVENT_W-1:0] : '0;
  assign link_event_mask_next = write_mask[LINK_EVENT_W-1:0] & access.data[LINK_EVENT_W-1:0] |
      ~write_mask[LINK_EVENT_W-1:0] & link_event_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_link_up_q <= 1'b0;
    end else begin
      peer_link_up_q <= peer_svc_status.link_up;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_event_q <= '0;
    end else if (write_link_event || (link_event_set != '0)) begin
      link_event_q <= (link_event_q & ~link_event_clear) | link_event_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_event_mask_q <= '1;
    end else if (write_link_event_mask) begin
      link_event_mask_q <= link_event_mask_next;
    end
  end

  assign regs_irq_raise[IRQ_LINK] =
      ((link_event_set & ~link_event_mask_q) != '0) ||
      (write_link_event_mask && ((link_event_mask_q & ~link_event_mask_next & link_event_q) != '0));

  // Sealed-path events
  logic [NUM_SEC_EVENTS-1:0] seal_event_q;
  logic [NUM_SEC_EVENTS-1:0] seal_event_mask_q;
  logic [NUM_SEC_EVENTS-1:0] seal_event_set;
  logic [NUM_SEC_EVENTS-1:0] seal_event_clear;
  logic [NUM_SEC_EVENTS-1:0] seal_event_mask_next;

  assign seal_event_set = SIDE_IS_HOST ? '0 : sec_svc_events;
  assign seal_event_clear = write_seal_event ?
      access.data[NUM_SEC_EVENTS-1:0] & write_mask[NUM_SEC_EVENTS-1:0] : '0;
  assign seal_event_mask_next = write_mask[NUM_SEC_EVENTS-1:0] & access.data[NUM_SEC_EVENTS-1:0] |
      ~write_mask[NUM_SEC_EVENTS-1:0] & seal_event_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seal_event_q <= '0;
    end else if (write_seal_event || (seal_event_set != '0)) begin
      seal_event_q <= (seal_event_q & ~seal_event_clear) | seal_event_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seal_event_mask_q <= SEAL_EVENT_MASK_RESET;
    end else if (write_seal_event_mask) begin
      seal_event_mask_q <= seal_event_mask_next;
    end
  end

  assign regs_irq_raise[IRQ_SEAL] =
      ((seal_event_set & ~seal_event_mask_q) != '0) ||
      (write_seal_event_mask && ((seal_event_mask_q & ~seal_event_mask_next & seal_event_q) != '0));

  // Interrupt vectors
  logic [NUM_IRQ_SOURCES-1:0][VECTOR_W-1:0] vector_q;

  for (genvar source = 0; source < NUM_IRQ_SOURCES; source++) begin : gen_vector
    gva_svc_gated_reg #(
        .WIDTH(VECTOR_W),
        .RESET_VALUE(VECTOR_W'(source))
    ) u_vector (
        .clk(clk),
        .rst_n(rst_n),
        .enable(write_vector[source] && access.byte_enable[0]),
        .d(access.data[VECTOR_W-1:0]),
        .q(vector_q[source])
    );
  end

  assign regs_irq_vector = vector_q;

  // First-error log, with the header in a register file
  localparam int unsigned HEADER_WORDS = DATA_W / 32;
  localparam int unsigned HEADER_WORD_W = $clog2(HEADER_WORDS);

  logic                        error_logged_q;
  logic           [       3:0] error_cause_q;
  logic                        error_mask_q;
  logic                        error_mask_next;
  logic                        error_clear;
  logic                        error_load;
  gva_error_log_t              error_new;
  logic           [DATA_W-1:0] error_header;
  logic                        header_logged_q;

  assign error_clear = write_first_error && access.byte_enable[3] && access.data[31];
  assign error_new = rxp_svc_error.valid ? rxp_svc_error :
      seal_svc_error.valid ? seal_svc_error : npt_svc_error;
  assign error_load = error_new.valid && (!error_logged_q || error_clear);
  assign error_mask_next = access.byte_enable[0] ? access.data[0] : error_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_logged_q <= 1'b0;
    end else if (error_load || error_clear) begin
      error_logged_q <= error_load;
    end
  end

  gva_svc_gated_reg #(
      .WIDTH(4)
  ) u_error_cause (
      .clk(clk),
      .rst_n(rst_n),
      .enable(error_load),
      .d(error_new.cause),
      .q(error_cause_q)
  );

  gva_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(1),
      .MACRO("fakeregfile_64x64")
  ) u_error_header (
      .clk         (clk),
      .write_enable(error_load),
      .write_addr  (1'b0),
      .write_data  (error_new.header),
      .read_enable (error_header_read),
      .read_addr   (1'b0),
      .read_data   (error_header)
  );

  // Keep whether the log held a header when the read was made, because a
  // header loaded in that cycle is not in the read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_logged_q <= 1'b0;
    end else if (error_header_read) begin
      header_logged_q <= error_logged_q;
    end
  end

  assign error_header_rdata = header_logged_q ?
      error_header[32*access.offset[HEADER_WORD_W+1:2]+:32] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_mask_q <= 1'b1;
    end else if (write_error_mask) begin
      error_mask_q <= error_mask_next;
    end
  end

  assign regs_irq_raise[IRQ_ERROR] = (error_load && !error_mask_q) ||
      (write_error_mask && error_mask_q && !error_mask_next && error_logged_q);

  // Fields that these registers do not need
  logic unused_fields;

  assign unused_fields = ^{access.write, peer_svc_status.bus_master_enable, peer_svc_status.bdf,
      peer_svc_status.max_payload, peer_svc_status.max_read_request};

  // Read data
  logic [31:0] caps;

  assign caps = {7'd0, SIDE_IS_HOST, 8'(NUM_HOLD_BUFFERS), 8'(NUM_TAGS), 8'(NUM_CONTEXTS)};

  always_comb begin
    case (access.offset)
      OFFSET_ID: regs_read_data = ID_VALUE;
      OFFSET_CAPS: regs_read_data = caps;
      OFFSET_DOORBELL_STATUS: regs_read_data = doorbell_status_q;
      OFFSET_DOORBELL_MASK: regs_read_data = doorbell_mask_q;
      OFFSET_MESSAGE_STATUS: regs_read_data = 32'(message_status_q);
      OFFSET_MESSAGE_MASK: regs_read_data = 32'(message_mask_q);
      OFFSET_LINK_STATUS: regs_read_data = 32'(peer_link_up_q);
      OFFSET_LINK_EVENT: regs_read_data = 32'(link_event_q);
      OFFSET_LINK_EVENT_MASK: regs_read_data = 32'(link_event_mask_q);
      OFFSET_VECTOR_DOORBELL: regs_read_data = 32'(vector_q[IRQ_DOORBELL]);
      OFFSET_VECTOR_MESSAGE: regs_read_data = 32'(vector_q[IRQ_MESSAGE]);
      OFFSET_VECTOR_LINK: regs_read_data = 32'(vector_q[IRQ_LINK]);
      OFFSET_VECTOR_ERROR: regs_read_data = 32'(vector_q[IRQ_ERROR]);
      OFFSET_VECTOR_SEAL: regs_read_data = SIDE_IS_HOST ? '0 : 32'(vector_q[IRQ_SEAL]);
      OFFSET_SEAL_EVENT: regs_read_data = SIDE_IS_HOST ? '0 : 32'(seal_event_q);
      OFFSET_SEAL_EVENT_MASK: regs_read_data = SIDE_IS_HOST ? '0 : 32'(seal_event_mask_q);
      OFFSET_FIRST_ERROR:
      regs_read_data = {error_logged_q, 27'd0, error_logged_q ? error_cause_q : 4'd0};
      OFFSET_ERROR_MASK: regs_read_data = 32'(error_mask_q);
      default: regs_read_data = '0;
    endcase
  end

endmodule
