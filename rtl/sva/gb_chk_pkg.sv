// Shared checker properties
package gb_chk_pkg;

  // A request left waiting holds its payload until taken
  property p_held(rst_n, valid, ready, payload);
    !$past(
        rst_n && valid && !ready
    ) || (valid && (payload == $past(
        payload
    )));
  endproperty

endpackage
