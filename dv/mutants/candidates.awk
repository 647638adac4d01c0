# Mutant candidate lines

BEGIN {
  E = "([^A-Za-z_0-9]|$)"
  decl = "^(module|endmodule|interface|endinterface|package|endpackage|import|export|typedef|" \
         "localparam|parameter|input|output|inout|ref|logic|wire|reg|bit|byte|int|integer|" \
         "genvar|function|endfunction|task|endtask|generate|endgenerate|modport|struct|enum|" \
         "union|always_ff|always_comb|always_latch|initial|automatic|static)" E
  cond = "^((end[ \t]+)?else[ \t]+if|if|for|case|casez|casex|unique|unique0|priority|while)" E
  ctlname = "(valid|ready|vld|rdy|_en$|_en_|enable|state|sel|busy|full|empty|grant|gnt|req|" \
            "ack|hit|stall|park|push|pop|_we|_re$|start|done|pend|fire|take|hold|stale|live|" \
            "clear|flag)"
}

FNR == 1 { in_block = 0 }

{
  line = $0
  sub(/\/\/.*$/, "", line)
  gsub(/^[ \t]+|[ \t]+$/, "", line)
  seen[FILENAME SUBSEP line]++

  # Skip comments, declarations, block structure, port connections and bare names
  if (in_block) { if (line ~ /\*\//) in_block = 0; next }
  if (line ~ /^\/\*/) { if (line !~ /\*\//) in_block = 1; next }
  if (line == "" || line ~ /^`/ || line ~ decl) next
  if (line ~ ("^(begin|end|endcase|join|else)" E) && line !~ /if[ \t]*\(/ && line !~ /=/) next
  if (line ~ /^(default[ \t]*:)?[ \t]*(begin)?$/ || line ~ /^[.)#(}{]/) next
  if (line ~ /^[0-9]*'?[hdbo]?[0-9A-Fa-f_]+[ \t]*,?$/) next
  if (line ~ /^[A-Za-z_][A-Za-z_0-9:]*[ \t]+(#[ \t]*\(|[A-Za-z_][A-Za-z_0-9]*[ \t]*\()/ \
      && line !~ cond && line !~ /^(return|assign)[ \t]/) next
  if (line ~ /^[A-Za-z_][A-Za-z_0-9:.]*([ \t]*\[[^]]*\])*[ \t]+[A-Za-z_][A-Za-z_0-9]*([ \t]*\[[^]]*\])*[ \t]*[;,]?$/ \
      && line !~ /^(return|assign)[ \t]/) next
  if (line ~ /^[A-Za-z_][A-Za-z_0-9]*[ \t]*,?$/) next
  if (line ~ /^[A-Z_0-9]+[ \t]*=[^;]*,?$/ && line !~ /;/) next

  # Split an assignment into its target and value
  body = line
  sub(/^assign[ \t]+/, "", body)
  lhs = ""
  rhs = body
  if (match(body, /^[A-Za-z_][A-Za-z_0-9.]*(\[[^]]*\])*(\.[A-Za-z_0-9]+(\[[^]]*\])*)*[ \t]*(<=|=)/)) {
    lhs = substr(body, 1, RLENGTH)
    sub(/[ \t]*(<=|=)$/, "", lhs)
    rhs = substr(body, RLENGTH + 1)
  }

  # Sort into control and data
  # A line is control when it holds a condition, a select or a logical or relational operator, or
  # assigns a signal named as a valid, ready, enable, state, select, request, grant or flag.
  kind = "data"
  if (line ~ cond || line ~ /\?/) kind = "control"
  else if (lhs == "" && line ~ /^[A-Za-z_0-9'.{}, \[\]:-]+[ \t]*:[^:=]/ && line !~ /^[A-Za-z_0-9]+::/) kind = "control"
  else if (rhs ~ /&&|\|\||==|!=|<|>|!/) kind = "control"
  else if (lhs != "" && tolower(lhs) ~ ctlname) kind = "control"
  n++
  c_file[n] = FILENAME
  c_line[n] = FNR
  c_kind[n] = kind
  c_text[n] = line
  c_raw[n] = $0
}

# Print FILE:LINE:KIND:TEXT for the lines whose trimmed text occurs once in their file
END {
  for (i = 1; i <= n; i++)
    if (seen[c_file[i] SUBSEP c_text[i]] == 1)
      printf "%s:%d:%s:%s\n", c_file[i], c_line[i], c_kind[i], c_raw[i]
}
