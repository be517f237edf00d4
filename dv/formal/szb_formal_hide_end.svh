// Show simulation checks again
`undef SYNTHESIS
