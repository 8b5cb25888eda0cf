// Key store internal types
package gva_keys_pkg;

  // Register targets of the key store
  typedef enum logic [3:0] {
    TARGET_NONE           = 4'd0,
    TARGET_GRACE          = 4'd1,
    TARGET_LIMIT_LOW      = 4'd2,
    TARGET_LIMIT_HIGH     = 4'd3,
    TARGET_KEY_REFUSAL    = 4'd4,
    TARGET_KEY_STATUS     = 4'd5,
    TARGET_SALT_SEND      = 4'd6,
    TARGET_SALT_RECEIVE   = 4'd7,
    TARGET_EPOCH          = 4'd8,
    TARGET_CONTEXT_STATUS = 4'd9,
    TARGET_COUNTER_LOW    = 4'd10,
    TARGET_COUNTER_HIGH   = 4'd11,
    TARGET_CONTROL        = 4'd12,
    TARGET_HOLDS          = 4'd13
  } target_e;

endpackage
