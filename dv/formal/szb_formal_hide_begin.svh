// Hide simulation checks from here on
//
// The files read after this one, up to szb_formal_hide_end.svh, are elaborated
// as for synthesis. Their checks are implications, which the formal flow cannot
// read, and they belong to other units' tests. Read with read_slang --single-unit.
`define SYNTHESIS
