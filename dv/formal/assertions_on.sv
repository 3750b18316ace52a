// Turns the assertion blocks of the files read after this one back on
`undef SYNTHESIS
