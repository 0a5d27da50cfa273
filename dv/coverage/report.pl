#!/usr/bin/env perl
# Coverage report from merged Verilator data: usage report.pl DIR EXCLUSIONS DATA...
# Writes DIR/summary.txt (lines and branches per unit), DIR/points.txt (hits per
# cover point) and DIR/missed.txt (every missed line and branch).
use strict;
use warnings;

my ($dir, $exclusions, @data) = @ARGV;
die "usage: report.pl DIR EXCLUSIONS DATA...\n" unless $dir && $exclusions && @data;

# Exclusions: file, the source text of the line, reason
my %excluded;
my %used;
open(my $ex, '<', $exclusions) or die "$exclusions: $!\n";
while (<$ex>) {
  chomp;
  next if /^\s*(#|$)/;
  my ($file, $text, $reason) = split /\t/;
  die "$exclusions:$.: want file, text and reason separated by tabs\n" unless $reason;
  $excluded{"$file\t$text"} = $reason;
}
close $ex;

# Source lines, read once per file
my %source;
sub source_line {
  my ($file, $line) = @_;
  unless ($source{$file}) {
    open(my $in, '<', $file) or return '';
    my @lines = <$in>;
    close $in;
    $source{$file} = \@lines;
  }
  my $text = $source{$file}[$line - 1] // '';
  $text =~ s/^\s+|\s+$//g;
  return $text;
}

# Points keyed by file, line, column, type and name, so that instances,
# parameter sets and benches add up to one count per source point
my %hits;
my %points;
for my $data (@data) {
  open(my $in, '<', $data) or die "$data: $!\n";
  while (<$in>) {
    next unless /^C '(.*)' (\d+)$/;
    my ($key, $count) = ($1, $2);
    my %field;
    for my $pair (split /\x01/, $key) {
      next if $pair eq '';
      my ($name, $value) = split /\x02/, $pair, 2;
      $field{$name} = $value;
    }
    my $type = $field{t} // '';
    if ($type eq 'user') {
      my $module = $field{page} // '';
      $module =~ s{^v_user/}{};
      $module =~ s/__.*//;
      $points{"$module.$field{o}"} += $count;
      next;
    }
    next unless $type eq 'line' || $type eq 'branch';
    next unless $field{f} =~ m{^rtl/};
    my $id = join("\t", $field{f}, $field{l}, $field{n}, $type, $field{o});
    $hits{$id} += $count;
  }
  close $in;
}

# Shipped files, from the top's file list
my @shipped;
sub expand {
  my ($list) = @_;
  open(my $in, '<', $list) or die "$list: $!\n";
  while (<$in>) {
    chomp;
    s/#.*//;
    s/^\s+|\s+$//g;
    next if $_ eq '' || /^\+/;
    if (/^-f\s+(\S+)/) { expand($1); } else { push @shipped, $_; }
  }
  close $in;
}
expand('rtl/thb_top.f');

sub unit_of {
  my ($file) = @_;
  return $file =~ m{^rtl/([^/]+)/} ? $1 : 'rtl';
}

my (%total, %covered, %dropped, %files_seen);
open(my $missed, '>', "$dir/missed.txt") or die "$dir/missed.txt: $!\n";
for my $id (sort keys %hits) {
  my ($file, $line, $column, $type, $name) = split /\t/, $id;
  my $unit = unit_of($file);
  $files_seen{$file} = 1;
  my $text = source_line($file, $line);
  if (exists $excluded{"$file\t$text"}) {
    $used{"$file\t$text"} = 1;
    $dropped{$unit}++;
    $dropped{'total'}++;
    next;
  }
  $total{$unit}{$type}++;
  $total{'total'}{$type}++;
  if ($hits{$id} > 0) {
    $covered{$unit}{$type}++;
    $covered{'total'}{$type}++;
  } else {
    print $missed "$file:$line: $type $name: $text\n";
  }
}
close $missed;

sub figure {
  my ($unit, $type) = @_;
  my $all = $total{$unit}{$type} // 0;
  my $hit = $covered{$unit}{$type} // 0;
  return sprintf('%d/%d %.1f%%', $hit, $all, $all ? 100.0 * $hit / $all : 0);
}

open(my $out, '>', "$dir/summary.txt") or die "$dir/summary.txt: $!\n";
printf $out "%-8s %-20s %-20s %s\n", 'unit', 'lines', 'branches', 'excluded';
my %units = map { unit_of($_) => 1 } @shipped;
for my $unit ((sort grep { exists $total{$_} } keys %units), 'total') {
  printf $out "%-8s %-20s %-20s %d\n", $unit, figure($unit, 'line'), figure($unit, 'branch'),
    $dropped{$unit} // 0;
}
for my $file (@shipped) {
  print $out "no points: $file\n" unless $files_seen{$file} || $excluded{"$file\t*"};
}
for my $key (sort keys %excluded) {
  next if $used{$key} || $key =~ /\t\*$/;
  my ($file, $text) = split /\t/, $key;
  print $out "unused exclusion: $file: $text\n";
}
close $out;

open($out, '>', "$dir/points.txt") or die "$dir/points.txt: $!\n";
printf $out "%-48s %s\n", $_, $points{$_} for sort keys %points;
close $out;
