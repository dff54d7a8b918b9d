#!/usr/bin/env bash
# draws one-line rtl faults into mutants/table.tsv
#   draw.sh --lines          logic lines and shares of every unit
#   draw.sh --init           writes the table header with the shares (once)
#   draw.sh UNIT...          appends the missing rows of each unit
#   draw.sh --list UNIT      every candidate line of a unit with its fault
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
cd "${root}"

table=mutants/table.tsv
total=30
seed=furlong-mutants-1
test_seed=1

# unit, its files, its unit test
units="
axs rtl/fl_axs*.v axs
tag rtl/fl_tag*.v tag
dat rtl/fl_dat*.v dat
mem rtl/fl_mem.v mem
msh rtl/fl_msh*.v msh
wbb rtl/fl_wbb*.v wbb
lib rtl/lib/*.v lib
qos rtl/fl_qos.v qos
thr rtl/fl_thr.v thr
pfe rtl/fl_pfe.v pfe
mnt rtl/fl_mnt.v mnt
csr rtl/fl_csr*.v csr
apb rtl/fl_apb.v apb
"

unit_files() {
  local pattern
  pattern="$(echo "${units}" | awk -v u="$1" '$1 == u {print $2}')"
  [ -n "${pattern}" ] || { echo "unknown unit $1" >&2; exit 1; }
  # shellcheck disable=SC2086
  ls ${pattern}
}

unit_test() {
  echo "${units}" | awk -v u="$1" '$1 == u {print $3}'
}

# every statement line of the files, with its kind and its fault:
# file, line, kind, operator, old text, new text (operator and new text are "-" when none applies)
statements() {
  perl -e '
    use strict;
    use warnings;

    my $ctl = qr/valid|ready|state|fsm|req|ack|grant|gnt|hit|full|empty|busy|stall|nak|cnt|count|ptr|sel|push|pop|fire|take|live|occ|claim|prio|pend|done|(?:^|_)en(?:_|$)|(?:^|_)go(?:_|$)/;
    my $paren = qr/(\((?:[^()]++|(?-1))*\))/;

    # positions of top-level characters: outside (), [] and {}
    sub top_level {
      my ($text, $start) = @_;
      my @depth = (0, 0, 0);
      my @top;
      for my $i (0 .. length($text) - 1) {
        my $c = substr($text, $i, 1);
        if    ($c eq "(") { $depth[0]++; }
        elsif ($c eq ")") { $depth[0]--; }
        elsif ($c eq "[") { $depth[1]++; }
        elsif ($c eq "]") { $depth[1]--; }
        elsif ($c eq "{") { $depth[2]++; }
        elsif ($c eq "}") { $depth[2]--; }
        elsif ($i >= $start && !$depth[0] && !$depth[1] && !$depth[2]) { push @top, $i; }
      }
      return @top;
    }

    # left-hand side and right-hand side of a whole one-line assignment
    sub assignment {
      my ($code) = @_;
      if ($code =~ /^(\s*(?:assign\s+|wire\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?)?)([A-Za-z_]\w*(?:\s*\[[^\]]*\])*)(\s*)(<=|=)(\s*)(.*?);\s*$/) {
        return ($1, $2, $3, $4, $5, $6);
      }
      return;
    }

    sub mutate {
      my ($code) = @_;
      my $new;

      # invert a condition
      if ($code =~ /^(\s*(?:end\s+)?(?:else\s+)?if\s*)$paren/) {
        ($new = $code) =~ s/^(\s*(?:end\s+)?(?:else\s+)?if\s*)$paren/$1(!$2)/;
        return ("cond", $new);
      }

      # swap && and ||
      if ($code =~ /(&&|\|\|)/) {
        my $to = $1 eq "&&" ? "||" : "&&";
        ($new = $code) =~ s/\Q$1\E/$to/;
        return ("logic", $new);
      }

      # swap == and !=
      if ($code =~ /(?<![=!<>])(==|!=)(?!=)/) {
        my $to = $1 eq "==" ? "!=" : "==";
        ($new = $code) =~ s/(?<![=!<>])(==|!=)(?!=)/$to/;
        return ("eq", $new);
      }

      # < and <=, > and >=, outside a nonblocking assignment
      my $compare = $code;
      my @lhs = assignment($code);
      my $skip = 0;
      if (@lhs && $lhs[3] eq "<=") { $skip = length($lhs[0] . $lhs[1] . $lhs[2]) + 2; }
      pos($compare) = $skip;
      if ($compare =~ /\G.*?(?<![<>=!])(<|>=|>)(?![<>=])/g) {
        my $at = pos($compare) - length($1);
        my $to = $1 eq "<" ? "<=" : $1 eq ">" ? ">=" : ">";
        $new = substr($code, 0, $at) . $to . substr($code, $at + length($1));
        return ("rel", $new);
      }

      # swap + and - of a top-level binary operator
      for my $i (top_level($code, 0)) {
        my $c = substr($code, $i, 1);
        next unless $c eq "+" || $c eq "-";
        next if substr($code, $i + 1, 1) eq ":";
        my $before = substr($code, 0, $i);
        next unless $before =~ /[\w)\]]\s*$/;
        $new = $before . ($c eq "+" ? "-" : "+") . substr($code, $i + 1);
        return ("arith", $new);
      }

      # flip a one-bit constant
      if ($code =~ /1\x27b([01])/) {
        my $to = $1 eq "0" ? "1" : "0";
        ($new = $code) =~ s/1\x27b[01]/1\x27b$to/;
        return ("const", $new);
      }

      # drop the last term of an & or | chain
      if (@lhs) {
        my ($head, $name, $gap, $op, $space, $rhs) = @lhs;
        my @ops;
        for my $i (top_level($rhs, 0)) {
          my $c = substr($rhs, $i, 1);
          if ($c =~ /[?^=<>+\-*]/) { @ops = (); last; }
          next unless $c eq "&" || $c eq "|";
          next unless substr($rhs, 0, $i) =~ /[\w)\]}]\s*$/;
          push @ops, $i;
        }
        my %kinds = map { substr($rhs, $_, 1) => 1 } @ops;
        if (@ops && keys(%kinds) == 1) {
          my $cut = substr($rhs, 0, $ops[-1]);
          $cut =~ s/\s+$//;
          $new = "$head$name$gap$op$space$cut;";
          return ("term", $new);
        }
      }

      # stuck: a register keeps its value
      if (@lhs && $lhs[3] eq "<=" && $lhs[5] ne $lhs[1]) {
        $new = "$lhs[0]$lhs[1]$lhs[2]<=$lhs[4]$lhs[1];";
        return ("stuck", $new);
      }

      # off by one: lowest bit of a constant index or a sized decimal constant
      if ($code =~ /\[(\d+)\]/) {
        my $to = $1 ^ 1;
        ($new = $code) =~ s/\[\d+\]/[$to]/;
        return ("index", $new);
      }
      if ($code =~ /(\d+)\x27d(\d+)/) {
        my $to = $2 ^ 1;
        ($new = $code) =~ s/(\d+)\x27d\d+/$1\x27d$to/;
        return ("index", $new);
      }

      # invert the right-hand side of a combinational assignment
      if (@lhs && $lhs[3] eq "=") {
        $new = "$lhs[0]$lhs[1]$lhs[2]=$lhs[4]~($lhs[5]);";
        return ("invert", $new);
      }

      return ("-", "-");
    }

    for my $file (@ARGV) {
      open(my $in, "<", $file) or die "$file: $!";
      my ($block, $header, $function) = (0, 0, 0);
      while (my $line = <$in>) {
        chomp $line;
        my $n = $.;
        my $code = $line;
        my $comment = "";

        # block comments
        if ($block) {
          next unless $code =~ s/^.*?\*\///;
          $block = 0;
        }
        $code =~ s/\/\*.*?\*\///g;
        if ($code =~ s/\/\*.*$//) { $block = 1; }
        if ($code =~ s/(\s*\/\/.*)$//) { $comment = $1; }
        next if $code =~ /^\s*$/;

        # module header and port list
        if ($code =~ /^\s*module\b/) { $header = 1; }
        if ($header) {
          $header = 0 if $code =~ /\)\s*;\s*$/;
          next;
        }

        # function bodies build constant tables
        if ($code =~ /^\s*function\b/) { $function = 1; next; }
        if ($function) {
          $function = 0 if $code =~ /^\s*endfunction\b/;
          next;
        }

        # declarations, structure and instance port lists
        next if $code =~ /^\s*(input|output|inout|reg|integer|genvar|localparam|parameter|real|time|event)\b/;
        next if $code =~ /^\s*wire\b/ && $code !~ /=/;
        next if $code =~ /^\s*`/;
        next if $code =~ /^\s*(endmodule|generate|endgenerate|always|initial|for|endcase|case|casez|default\s*:)\b/;
        next if $code =~ /^\s*((end|begin|else)\b\s*)+(:\s*\w+\s*)?$/;
        next if $code =~ /^\s*[.)]/;
        next if $code =~ /^\s*if\s*\(\s*!\s*rst_n\s*\)/;
        next if $code =~ /^\s*\w+\s*#?\s*\($/ || $code =~ /^\s*\w+\s*#\s*\(/;
        next if $code =~ /^\s*\w+\s+\w+\s*\($/;

        my ($op, $new) = mutate($code);
        my $kind = "data";
        if ($code =~ /^\s*(end\s+)?(else\s+)?(if|case)\b/ || $code =~ /^\s*[\w\x27]+\s*:/) {
          $kind = "control";
        } elsif ($code =~ /^\s*(?:assign\s+|wire\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?)?(\w+)[^=]*?(?<![=!<>])(<=|=)(?!=)/ && $1 =~ $ctl) {
          $kind = "control";
        }
        my $old = $code . $comment;
        $old =~ s/^\s+|\s+$//g;
        if ($new ne "-") {
          $new .= $comment;
          $new =~ s/^\s+|\s+$//g;
        }
        print join("\t", $file, $n, $kind, $op, $old, $new), "\n";
      }
      close($in);
    }
  ' "$@"
}

# a fixed byte stream per unit, so that the draw repeats
random_source() {
  openssl enc -aes-256-ctr -md sha256 -nosalt -pass "pass:${seed}-$1" < /dev/zero 2> /dev/null
}

logic_lines() {
  # shellcheck disable=SC2046
  statements $(unit_files "$1") | wc -l
}

# shares by largest remainder; the control half alternates on odd shares
shares() {
  local unit
  for unit in $(echo "${units}" | awk 'NF {print $1}'); do
    echo "${unit} $(logic_lines "${unit}")"
  done | awk -v total="${total}" '
    { name[NR] = $1; lines[NR] = $2; sum += $2 }
    END {
      for (i = 1; i <= NR; i++) {
        exact = total * lines[i] / sum
        share[i] = int(exact)
        rest[i] = exact - share[i]
        given += share[i]
      }
      while (given < total) {
        best = 0
        for (i = 1; i <= NR; i++) if (!best || rest[i] > rest[best]) best = i
        share[best]++
        rest[best] = -1
        given++
      }
      odd = 0
      for (i = 1; i <= NR; i++) {
        control = int(share[i] / 2)
        if (share[i] % 2) { if (odd % 2 == 0) control++; odd++ }
        print name[i], lines[i], share[i], control
      }
    }'
}

init_table() {
  [ ! -e "${table}" ] || { echo "${table} exists: shares are fixed once" >&2; exit 1; }
  {
    echo "# one-line rtl faults, drawn by mutants/draw.sh and run by mutants/run.sh"
    echo "# each unit has a share of the ${total} rows in proportion to its logic lines at the first draw,"
    echo "# half of them control; a unit's rows are drawn once its own tests pass"
    echo "# fl_slice and fl_top are wiring with no unit test and have no share"
    echo "# share UNIT LOGIC_LINES ROWS CONTROL_ROWS"
    shares | awk '{printf "# share %s %d %d %d\n", $1, $2, $3, $4}'
    printf "id\tunit\tfile\tline\told\tnew\tkind\ttest\tseed\n"
  } > "${table}"
}

# where each row of a unit now stands, found as run.sh finds it, so that a moved line is not drawn twice
used_lines() {
  local file line old at
  while IFS=$'\t' read -r _ _ file line old _; do
    at="$(MUTANT_OLD="${old}" awk -v line="${line}" -f mutants/locate.awk "${file}")"
    if [ -n "${at}" ]; then
      echo "${file}:${at}"
    fi
  done < <(awk -F'\t' -v u="$1" '$1 ~ /^m[0-9]+$/ && $2 == u' "${table}")
}

draw_unit() {
  local unit="$1"
  local share control test next used drawn
  [ -f "${table}" ] || { echo "no ${table}: run draw.sh --init first" >&2; exit 1; }
  read -r share control < <(awk -v u="${unit}" '$1 == "#" && $2 == "share" && $3 == u {print $5, $6}' "${table}")
  [ -n "${share:-}" ] || { echo "unit ${unit} has no share in ${table}" >&2; exit 1; }
  test="$(unit_test "${unit}")"
  # removed rows keep their ids
  next="$(awk -F'\t' '{sub(/^# /, "", $1)} $1 ~ /^m[0-9]+$/ {n = substr($1, 2) + 0; if (n > max) max = n} END {print max + 1}' "${table}")"
  used="$(mktemp)"
  drawn="$(mktemp)"
  used_lines "${unit}" > "${used}"

  # shellcheck disable=SC2046
  statements $(unit_files "${unit}") |
    shuf --random-source=<(random_source "${unit}") |
    awk -F'\t' -v OFS='\t' -v unit="${unit}" -v share="${share}" -v control="${control}" \
      -v test="${test}" -v seed="${test_seed}" -v next_id="${next}" -v table="${table}" -v used_file="${used}" '
      BEGIN {
        while ((getline row < table) > 0) {
          split(row, field, "\t")
          if (field[1] !~ /^m[0-9]+$/ || field[2] != unit) continue
          have++
          if (field[7] == "control") have_control++
        }
        while ((getline row < used_file) > 0) used[row] = 1
      }
      $4 != "-" && !(($1 ":" $2) in used) && have < share {
        if ($3 == "control" && have_control >= control) next
        if ($3 == "data" && have - have_control >= share - control) next
        printf "m%03d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n", next_id, unit, $1, $2, $5, $6, $3, test, seed
        next_id++
        have++
        if ($3 == "control") have_control++
      }
      END {
        if (have < share) printf "unit %s: only %d of %d rows drawn\n", unit, have, share > "/dev/stderr"
      }' > "${drawn}"

  # new rows go below the last row, above the removed rows
  awk -v drawn="${drawn}" '
    /^# removed rows/ && !done { while ((getline row < drawn) > 0) print row; done = 1 }
    { print }
    END { if (!done) while ((getline row < drawn) > 0) print row }' "${table}" > "${table}.new"
  mv "${table}.new" "${table}"
  rm -f "${used}" "${drawn}"
}

case "${1:-}" in
  --lines)
    shares | awk 'BEGIN {print "unit lines share control"} {print}'
    ;;
  --init)
    init_table
    ;;
  --list)
    # shellcheck disable=SC2046
    statements $(unit_files "$2")
    ;;
  "" | -*)
    echo "usage: $0 --lines | --init | --list UNIT | UNIT..." >&2
    exit 2
    ;;
  *)
    for unit in "$@"; do
      draw_unit "${unit}"
    done
    ;;
esac
