// FDB entry layout and table commands
package ptl_fdb_pkg;
  import ptl_pkg::*;

  typedef struct packed {
    logic       parity;
    logic       valid;
    logic       is_static;
    logic       multicast;
    logic [1:0] age;
    mac_t       mac;
    vid_t       vid;
    port_mask_t mask;
    logic       stream_valid;
    stream_t    stream;
  } fdb_entry_t;

  typedef fdb_entry_t [FDB_WAYS-1:0] fdb_set_t;

  typedef struct packed {
    logic       parity;
    port_mask_t members;
  } vlan_entry_t;

  // Table window operations
  typedef enum logic [3:0] {
    CMD_READ   = 4'd0,
    CMD_WRITE  = 4'd1,
    CMD_INSERT = 4'd2,
    CMD_DELETE = 4'd3,
    CMD_FLUSH  = 4'd4
  } fdb_cmd_e;

  // A dynamic entry is removed by the sweep that finds it this old
  localparam logic [1:0] AGE_REMOVE = 2'd2;

  // Even parity over the whole entry
  function automatic fdb_entry_t seal(input fdb_entry_t entry);
    fdb_entry_t sealed;
    sealed = entry;
    sealed.parity = 1'b0;
    sealed.parity = ^sealed;
    return sealed;
  endfunction

  function automatic vlan_entry_t seal_vlan(input port_mask_t members);
    vlan_entry_t sealed;
    sealed.members = members;
    sealed.parity  = ^members;
    return sealed;
  endfunction

endpackage
