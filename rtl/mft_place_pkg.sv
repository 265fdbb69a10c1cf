package mft_place_pkg;

  import mft_pkg::*;

  localparam int unsigned NUM_STREAMS = 4;
  localparam int unsigned FILL_W = 6;
  localparam int unsigned OPEN_INDEX_W = 8;
  localparam int unsigned AUX_W = 32;
  localparam int unsigned ORDER_W = 16;
  localparam lba_t LBA_NONE = 32'hFFFF_FFFF;

  typedef logic [FILL_W-1:0] fill_t;
  typedef logic [OPEN_INDEX_W-1:0] open_index_t;
  typedef logic [ORDER_W-1:0] order_t;

  // slot record written at placement
  typedef struct packed {
    logic [2:0]       kind;
    lba_t             lba;
    handle_t          handle;
    logic [AUX_W-1:0] aux;
  } place_slot_t;

  // group record written at seal
  typedef struct packed {
    logic [1:0]        stream;
    logic              summary;
    seq_t              seq_base;
    fill_t             slots;
    fill_t             fill;
    sb_t               sb;
    logic [PAGE_W-1:0] page_base;
    die_id_t           die_id;
    die_blocks_t       blocks;
  } group_meta_t;

  // sequence report work, a sealed host group or one deallocate
  typedef struct packed {
    logic    dealloc;
    group_t  group;
    hz_idx_t hz_idx;
    seq_t    seq;
    fill_t   count;
    holder_t holder;
  } report_job_t;

  // summary staging work, one sealed group
  typedef struct packed {
    group_t                    group;
    logic [1:0]                stream;
    logic                      summary;
    die_id_t                   die_id;
    logic [PAGE_W-1:0]         page_base;
    logic [PLANES_PER_DIE-1:0] plane_mask;
    fill_t                     fill;
    open_index_t               open_index;
    order_t                    order;
    ppa_t                      ppa;
    logic                      anchor;
  } stage_job_t;

  // program job waiting for its superblock name, a summary job also for the data groups
  // of its stream sealed before it
  typedef struct packed {
    group_t      group;
    logic [1:0]  stream;
    open_index_t open_index;
    order_t      order;
    ppa_t        ppa;
  } issue_job_t;

  // host unit after the hot/cold decision
  typedef struct packed {
    logic        cold;
    place_unit_t unit;
  } class_unit_t;

  // relocation or metadata slot offered to placement
  typedef struct packed {
    logic [1:0]       stream;
    logic [2:0]       kind;
    lba_t             lba;
    handle_t          handle;
    logic [AUX_W-1:0] aux;
  } stream_slot_t;

  // relocation or metadata slot after its program succeeded, or an anchor slot whose program
  // failed, which is not placed again
  typedef struct packed {
    logic [1:0]       stream;
    logic [2:0]       kind;
    lba_t             lba;
    handle_t          handle;
    logic [AUX_W-1:0] aux;
    ppa_t             ppa;
    logic             failed;
  } stream_done_t;

  // group buffer released by one of its two owners
  typedef struct packed {
    group_t     group;
    logic [1:0] stream;
  } group_release_t;

  // data slot of a failed group on its way back to the core
  typedef struct packed {
    logic [1:0]  stream;
    logic        last;
    place_slot_t slot;
  } replace_slot_t;

  // failed group waiting for its slots to be read, with the planes of its seal and those whose
  // slots were programmed and completed
  typedef struct packed {
    group_t                    group;
    logic [1:0]                stream;
    fill_t                     fill;
    logic [PLANES_PER_DIE-1:0] planes;
    logic [PLANES_PER_DIE-1:0] kept;
  } failed_group_t;

  function automatic fill_t group_slots(input logic [PLANES_PER_DIE-1:0] mask);
    fill_t planes;
    planes = '0;
    for (int p = 0; p < PLANES_PER_DIE; p++) begin
      planes = planes + fill_t'(mask[p]);
    end
    return (planes << 3) + (planes << 2);
  endfunction

  function automatic logic [PLANE_W-1:0] first_plane(input logic [PLANES_PER_DIE-1:0] mask);
    logic [PLANE_W-1:0] plane;
    plane = '0;
    for (int p = PLANES_PER_DIE - 1; p >= 0; p--) begin
      if (mask[p]) begin
        plane = PLANE_W'(p);
      end
    end
    return plane;
  endfunction

  // next good plane after the given one, with bit PLANE_W set when none is left
  function automatic logic [PLANE_W:0] next_plane(input logic [PLANES_PER_DIE-1:0] mask,
                                                  input logic [PLANE_W-1:0] plane);
    logic [PLANE_W:0] next;
    next = {1'b1, first_plane(mask)};
    for (int p = PLANES_PER_DIE - 1; p >= 0; p--) begin
      if (mask[p] && PLANE_W'(p) > plane) begin
        next = {1'b0, PLANE_W'(p)};
      end
    end
    return next;
  endfunction

  // position in the group of an operation over the planes of its seal
  function automatic fill_t sealed_position(input logic [PLANES_PER_DIE-1:0] mask,
                                            input logic [1:0] page, input logic [PLANE_W-1:0] plane,
                                            input logic [SLOT_W-1:0] slot);
    fill_t planes;
    fill_t rank;
    planes = '0;
    rank   = '0;
    for (int p = 0; p < PLANES_PER_DIE; p++) begin
      planes = planes + fill_t'(mask[p]);
      if (PLANE_W'(p) < plane) begin
        rank = rank + fill_t'(mask[p]);
      end
    end
    return fill_t'(page) * (planes << 2) + (rank << 2) + fill_t'(slot);
  endfunction

  // plane of a group position over the planes of its seal, from the position divided by four
  function automatic logic [PLANE_W-1:0] position_plane(input logic [PLANES_PER_DIE-1:0] mask,
                                                        input logic [3:0] quad);
    logic [2:0] planes;
    logic [1:0] third;
    logic [1:0] rank;
    logic [2:0] seen;
    logic [PLANE_W-1:0] plane;
    planes = '0;
    for (int p = 0; p < PLANES_PER_DIE; p++) begin
      planes = planes + 3'(mask[p]);
    end
    case (quad)
      4'd1, 4'd4, 4'd7, 4'd10: third = 2'd1;
      4'd2, 4'd5, 4'd8, 4'd11: third = 2'd2;
      default: third = 2'd0;
    endcase
    case (planes)
      3'd2: rank = {1'b0, quad[0]};
      3'd3: rank = third;
      3'd4: rank = quad[1:0];
      default: rank = '0;
    endcase
    seen  = '0;
    plane = '0;
    for (int p = 0; p < PLANES_PER_DIE; p++) begin
      if (mask[p] && seen == {1'b0, rank}) begin
        plane = PLANE_W'(p);
      end
      seen = seen + 3'(mask[p]);
    end
    return plane;
  endfunction

  function automatic logic is_host(input logic [1:0] stream);
    return stream == STREAM_HOT || stream == STREAM_COLD;
  endfunction

  function automatic logic [2:0] job_class(input logic [1:0] stream);
    logic [2:0] cls;
    case (stream)
      STREAM_RELOC: cls = CLS_RELOC;
      STREAM_META:  cls = CLS_META;
      default:      cls = CLS_HOST_PROG;
    endcase
    return cls;
  endfunction

endpackage
