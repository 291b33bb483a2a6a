`verilator_config

// At the layout size (KH_SMALL_BUILD) the tables hold fewer queues, tags and
// slots than the fixed field widths of kh_pkg (QidW, TagW, SlotW) can name,
// so a field indexes a table with its upper bits unused. Only these messages
// are waived, and only in this build, because the full size is linted
// without them.
lint_off -rule WIDTHTRUNC -file "*" -match "Bit extraction of * requires * bit index, not * bits."
lint_off -rule WIDTHTRUNC -file "*" -match "Input port connection 'addr_i' expects * bits on the pin connection*"
lint_off -rule WIDTHTRUNC -file "*" -match "Output port connection 'gnt_idx_o' expects * bits on the pin connection*"
lint_off -rule UNUSEDSIGNAL -file "*" -match "Bits of signal are not used: *"
