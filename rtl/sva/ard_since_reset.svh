// Cycles since reset for the checkers

`ifndef ARD_SINCE_RESET_SVH
`define ARD_SINCE_RESET_SVH

// Count the edges since aresetn was last sampled low, up to LIMIT. A property
// that reads N cycles of sampled history or of a checker delay line is gated
// by COUNT >= N, because disable iff covers only the reset cycles and a
// shorter reset leaves values from before it in that history.
`define ARD_COUNT_SINCE_RESET(COUNT, CLOCK, RESETN, LIMIT) \
  always_ff @(posedge CLOCK) begin \
    if (!(RESETN)) begin \
      COUNT <= 0; \
    end else if (COUNT < (LIMIT)) begin \
      COUNT <= COUNT + 1; \
    end \
  end

`endif
