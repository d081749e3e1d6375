#!/usr/bin/env bash
# usage: dv/mutants/draw.sh [COUNT]   (from the repository root; SEED=N repeats a draw)
# Draws COUNT new lines (30 by default), half in control logic and half in datapath, from the units'
# RTL, picks a fault for each from the operator list and appends the rows to dv/mutants/mutants.tsv.
# CLASS=control or CLASS=datapath draws all COUNT lines from that class, to restore the balance.
set -euo pipefail

count=${1:-30}
table=dv/mutants/mutants.tsv
control_names='state|valid|ready|count|counter|cnt|ptr|pointer|head|tail|busy|done|start|last|first|iter|phase|pending|active|full|empty|abort|owner|slot|timer|watchdog|cycle|beat|drain|flag|level|select|index|stage|mode|request|grant|lock|wait'
operators='swap-add-sub invert-condition constant-by-one swap-comparison bit-index drop-term eq-ne and-or'

random_source() {
  if [ -n "${SEED:-}" ]; then
    openssl enc -aes-256-ctr -pass "pass:$SEED" -nosalt </dev/zero 2>/dev/null
  else
    cat /dev/urandom
  fi
}

# fault operators: print the mutated line, or nothing if the operator does not apply
mutate() {
  perl -e '
    my ($op, $line) = @ARGV;
    my ($code, $comment) = ($line =~ m{^(.*?)(\s*//.*)?$});
    $comment //= "";
    my $operand = qr{[\w.'"'"']+(?:\[[^\]]*\])*};
    my $new = $code;
    if ($op eq "swap-add-sub") {
      $new =~ s/ \+ / - / or $new =~ s/ - / + /;
    } elsif ($op eq "invert-condition") {
      $new =~ s/\bif \(((?:[^()]++|\((?1)\))*)\)/if (!($1))/;
    } elsif ($op eq "constant-by-one") {
      $new =~ s{\b(\d+)'"'"'([dhb])([0-9a-fA-F_]+)\b}{
        my ($w, $b, $v) = ($1, $2, $3); $v =~ s/_//g;
        my $n = $b eq "d" ? $v : $b eq "h" ? hex($v) : oct("0b$v");
        my $m = $n > 0 ? $n - 1 : $n + 1; $m %= 2**$w if $w < 32;
        $b eq "d" ? "${w}'"'"'d$m" : $b eq "h" ? sprintf("%d'"'"'h%x", $w, $m) : sprintf("%d'"'"'b%b", $w, $m)
      }e or $new =~ s{([=<>+\-*] )(\d+)\b(?!'"'"')}{$1 . ($2 > 0 ? $2 - 1 : $2 + 1)}e;
    } elsif ($op eq "swap-comparison") {
      $new =~ s/\(($operand) (<=|>=|<|>) ($operand)\)/($3 $2 $1)/;
    } elsif ($op eq "bit-index") {
      $new =~ s{(\w)\[(\d+)\]}{$1 . "[" . ($2 > 0 ? $2 - 1 : $2 + 1) . "]"}e;
    } elsif ($op eq "drop-term") {
      $new =~ s/($operand) (?:\+|-|&|\||\^|&&|\|\|) $operand/$1/;
    } elsif ($op eq "eq-ne") {
      $new =~ s/==/!=/ or $new =~ s/!=/==/;
    } elsif ($op eq "and-or") {
      $new =~ s/&&/||/ or $new =~ s/\|\|/&&/ or $new =~ s/ & / | / or $new =~ s/ \| / & /;
    }
    print $new . $comment if $new ne $code;
  ' "$1" "$2"
}

# candidate lines: file, line number, class, text
candidates() {
  local file
  for file in rtl/*/*.v; do
    case "$file" in rtl/common/* | rtl/include/*) continue ;; esac
    perl -ne '
      BEGIN { ($file, $names) = splice(@ARGV, 0, 2); }
      chomp;
      (my $code = $_) =~ s{//.*}{};
      (my $text = $code) =~ s/^\s+|\s+$//g;
      if ($code =~ /^\s*always\b/) { $in_always = 1; $depth = 0; }
      if ($in_always) {
        my $opened = () = $code =~ /\bbegin\b/g;
        my $closed = () = $code =~ /\bend\b/g;
        $depth += $opened - $closed;
      }
      my $skip = $text eq "" || $text =~ m{^(input|output|inout|wire|reg|integer|genvar|localparam|parameter|module|endmodule|function|endfunction|task|endtask|generate|endgenerate|always|initial|begin|end|else|case|casez|endcase|default|for|`|/\*|\*)\b};
      # reset branches and rows of constant tables make weak mutants
      $skip ||= $text =~ /^if \(!rst_n\)/ || $text =~ /^[\d'"'"'a-fA-Fhdb_]+\s*:/;
      if (!$skip && $text =~ /[=<>+\-&|^!\[]/ && ($in_always || $text =~ /^assign /)) {
        my $class = ($in_always && $text =~ /($names)/) ? "control" : "datapath";
        print "$file\t$.\t$class\t$text\n";
      }
      $in_always = 0 if $in_always && $depth <= 0 && $code =~ /(\bend\b|;)\s*$/;
    ' "$file" "$control_names" "$file"
  done
}

# lines already in the table are not drawn again
taken=$(mktemp)
trap 'rm -f "$taken"' EXIT
if [ -f "$table" ]; then
  awk -F'\t' '!/^#/ && $1 != "id" { print $5 "\t" $7 }' "$table" >"$taken"
  last_id=$(awk -F'\t' '!/^#/ && $1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
else
  {
    printf '# Deliberate test bugs: each row is a one-line fault that dv/mutants/run.sh applies to a copy of the tree under build/mutants/ID, never to the RTL itself, to show that the named test catches it.\n'
    printf 'id\tunit\tclass\toperator\tfile\tline\told\tnew\ttest\n'
  } >"$table"
  last_id=0
fi

draw_class() {
  local class=$1 wanted=$2 file line class_found text op new unit kind
  local -A quota=([other]=$((wanted - wanted / 3)) [constant]=$((wanted / 3)))
  drawn=0
  while IFS=$'\t' read -r file line class_found text; do
    [ "$drawn" -ge "$wanted" ] && break
    if grep -qxF -- "$file"$'\t'"$text" "$taken" || [ "${per_file[$file]:-0}" -ge 2 ]; then
      continue
    fi

    # a constant is changed only where no other operator applies, because nearly every line holds one
    for op in $(printf '%s\n' $operators | grep -v constant-by-one | shuf --random-source=<(random_source)) constant-by-one; do
      new=$(mutate "$op" "$text")
      [ -n "$new" ] && break
    done
    [ -z "$new" ] && continue

    # lines whose only fault is a changed constant fill at most a third of the class, unless others run out
    kind=other
    [ "$op" = constant-by-one ] && kind=constant
    if [ "${quota[$kind]}" -le 0 ]; then
      deferred+=("$file"$'\t'"$line"$'\t'"$op"$'\t'"$text"$'\t'"$new")
      continue
    fi
    quota[$kind]=$((quota[$kind] - 1))
    add_row "$class" "$file" "$line" "$op" "$text" "$new"
  done < <(candidates | awk -F'\t' -v c="$class" '$3 == c' | shuf --random-source=<(random_source))

  local entry
  for entry in "${deferred[@]}"; do
    [ "$drawn" -ge "$wanted" ] && break
    IFS=$'\t' read -r file line op text new <<<"$entry"
    [ "${per_file[$file]:-0}" -ge 2 ] && continue
    add_row "$class" "$file" "$line" "$op" "$text" "$new"
  done
  deferred=()
  if [ "$drawn" -lt "$wanted" ]; then
    echo "draw: only $drawn $class lines could be drawn of $wanted" >&2
  fi
}

add_row() {
  local class=$1 file=$2 line=$3 op=$4 text=$5 new=$6 unit
  unit=$(basename "$(dirname "$file")")
  last_id=$((last_id + 1))
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\tTBD\n' "$last_id" "$unit" "$class" "$op" "$file" "$line" "$text" "$new" >>"$table"
  printf '%s\t%s\n' "$file" "$text" >>"$taken"
  per_file[$file]=$((${per_file[$file]:-0} + 1))
  drawn=$((drawn + 1))
}

# at most two lines of a file in one draw, so that long tables do not dominate
declare -A per_file=()
deferred=()
case "${CLASS:-}" in
  "") control_wanted=$((count / 2)) ;;
  control) control_wanted=$count ;;
  datapath) control_wanted=0 ;;
  *) echo "draw: CLASS must be control or datapath" >&2; exit 1 ;;
esac
draw_class control "$control_wanted"
control=$drawn
draw_class datapath $((count - control_wanted))
datapath=$drawn
echo "drew $control control and $datapath datapath lines into $table"
