// ============================================================================
// csh_cmd.f
// Command parser, contexts and tracker sources
// ============================================================================
rtl/cmd/csh_cmd_freelist.v
rtl/cmd/csh_cmd_parse.v
rtl/cmd/csh_cmd_update.v
rtl/cmd/csh_cmd_outbuf.v
rtl/cmd/csh_cmd_track.v
rtl/cmd/csh_cmd_stamp.v
rtl/cmd/csh_cmd.v
