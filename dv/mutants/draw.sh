#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw candidate one-line RTL faults for one unit
# =============================================================================
#
# Usage: dv/mutants/draw.sh <unit> [count] [seed]
#
# Prints rows "file<TAB>line<TAB>old text<TAB>new text" for lines of the unit's
# RTL files, drawn with shuf from a stream seeded by
# <seed>. The unit's files are those of rtl/<unit>/<unit>.f, or of every list
# in rtl/<unit>/ but the checker lists (*_chk.f), or of the list given as a
# path. Old and new text are the whole line without its indentation. The
# fault on each line is taken from the fixed operator list below, chosen by the
# line number among the operators that apply.

set -euo pipefail

unit=${1:?usage: draw.sh <unit> [count] [seed]}
count=${2:-5}
seed=${3:-1}
root=$(cd "$(dirname "$0")/../.." && pwd)
if [[ -f $unit ]]; then
  lists=("$(cd "$(dirname "$unit")" && pwd)/$(basename "$unit")")
elif [[ -f $root/rtl/$unit/$unit.f ]]; then
  lists=("$root/rtl/$unit/$unit.f")
else
  lists=()
  for list in "$root"/rtl/"$unit"/*.f; do
    [[ -f $list && $list != *_chk.f ]] && lists+=("$list")
  done
fi
if [[ ${#lists[@]} -eq 0 ]]; then
  echo "draw.sh: no file list for $unit" >&2
  exit 1
fi
command -v openssl >/dev/null || { echo "draw.sh: openssl is needed for the seeded stream" >&2; exit 1; }

# -----------------------------------------------------------------------------
# Files of the unit, relative to the repository root
# -----------------------------------------------------------------------------
files=()
for list in "${lists[@]}"; do
  folder=$(dirname "$list")
  while read -r entry; do
    entry=${entry%%//*}
    entry=${entry%%#*}
    entry=$(echo "$entry" | xargs)
    [[ $entry == *.sv ]] || continue
    [[ $entry == sim/* || $entry == */sim/* ]] && continue
    files+=("$(realpath --relative-to="$root" "$folder/$entry")")
  done <"$list"
done

if [[ ${#files[@]} -eq 0 ]]; then
  echo "draw.sh: no RTL files in ${lists[*]}" >&2
  exit 1
fi

# -----------------------------------------------------------------------------
# Candidate lines and their faults
# -----------------------------------------------------------------------------
seeded_stream() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt </dev/zero 2>/dev/null
}

cd "$root"
# Lines that only simulation sees (outside SYNTHESIS) are left out
for file in "${files[@]}"; do
  awk -v file="$file" '
    /^[ \t]*`ifndef[ \t]+SYNTHESIS/ { depth++; synth[depth] = 1; sim[depth] = 1; next }
    /^[ \t]*`ifdef[ \t]+SYNTHESIS/  { depth++; synth[depth] = 1; sim[depth] = sim[depth - 1]; next }
    /^[ \t]*`if(n)?def/              { depth++; synth[depth] = 0; sim[depth] = sim[depth - 1]; next }
    /^[ \t]*`else/                   { if (synth[depth] && !sim[depth - 1]) sim[depth] = !sim[depth]; next }
    /^[ \t]*`endif/                  { depth--; next }
    { if (!sim[depth]) printf "%s\t%d\t%s\n", file, NR, $0 }
  ' "$file"
done | shuf --random-source=<(seeded_stream "$seed") | perl -e '
  use strict;
  use warnings;

  my $wanted = shift;

  # Operator list, in a fixed order. Each entry rewrites the first match only.
  my @operators = (
    [ "== to !=",       qr/==/,                                sub { s/==/!=/ } ],
    [ "!= to ==",       qr/!=/,                                sub { s/!=/==/ } ],
    [ "< to <=",        qr/(?<![<=])<(?![<=])/,                sub { s/(?<![<=])<(?![<=])/<=/ } ],
    [ "> to >=",        qr/(?<![->=])>(?![>=])/,               sub { s/(?<![->=])>(?![>=])/>=/ } ],
    [ "&& to ||",       qr/&&/,                                sub { s/&&/||/ } ],
    [ "|| to &&",       qr/\|\|/,                              sub { s/\|\|/&&/ } ],
    [ "+ to -",         qr/(?<=\s)\+(?=\s)/,                   sub { s/(?<=\s)\+(?=\s)/-/ } ],
    [ "- to +",         qr/(?<=\s)-(?=\s)/,                    sub { s/(?<=\s)-(?=\s)/+/ } ],
    [ "+ 1 to + 2",     qr/\+ 1(?![\d\x27])/,                  sub { s/\+ 1(?![\d\x27])/+ 2/ } ],
    [ "~ removed",      qr/~(?=[\w(])/,                        sub { s/~(?=[\w(])// } ],
    [ "! removed",      qr/!(?=[\w(])/,                        sub { s/!(?=[\w(])// } ],
    [ "1\x27b1 to 1\x27b0", qr/1\x27b1/,                       sub { s/1\x27b1/1\x27b0/ } ],
    [ "1\x27b0 to 1\x27b1", qr/1\x27b0/,                       sub { s/1\x27b0/1\x27b1/ } ],
    [ "ternary arms swapped", qr/\?\s*([^:?;]+?)\s+:\s+([^:?;]+?)\s*;/,
      sub { s/\?\s*([^:?;]+?)\s+:\s+([^:?;]+?)\s*;/? $2 : $1;/ } ],
  );

  # Lines that carry no logic of their own
  my $skip = qr/^\s*($|\/\/|\/\*|\*|`|end\b|endcase|endmodule|endfunction|endtask|endgenerate|begin\b|else\s*(begin)?\s*$|
                (input|output|inout|logic|wire|reg|bit|int|integer|parameter|localparam|typedef|import|
                 module|package|endpackage|genvar|function|task|struct|enum|always\w*|initial|assert|cover)\b|
                \)\s*;?\s*$|\);)/x;

  my $drawn = 0;
  while (my $row = <STDIN>) {
    chomp $row;
    my ($file, $number, $text) = split /\t/, $row, 3;
    next if $text =~ $skip;
    (my $old = $text) =~ s/^\s+|\s+$//g;
    my @applicable = grep { $old =~ $_->[1] } @operators;
    next unless @applicable;
    my $operator = $applicable[$number % @applicable];
    local $_ = $old;
    $operator->[2]->();
    next if $_ eq $old;
    print join("\t", $file, $number, $old, $_), "\n";
    last if ++$drawn >= $wanted;
  }
' "$count"
