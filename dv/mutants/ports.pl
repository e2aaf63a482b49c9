#!/usr/bin/env perl
# Writes the header of each named RTL module as an empty black box, so that an
# equivalence proof reads a parent without elaborating its children.
# Usage: ports.pl RTL_DIR OUT_DIR MODULE...
use strict;
use warnings;

my ($rtl, $out, @modules) = @ARGV;
die "usage: ports.pl RTL_DIR OUT_DIR MODULE...\n" unless defined $out && @modules;
mkdir $out unless -d $out;
for my $module (@modules) {
  open my $in, '<', "$rtl/$module.sv" or die "$rtl/$module.sv: $!\n";
  my ($inside, $header) = (0, '');
  while (my $line = <$in>) {
    $inside ||= $line =~ /^module\s+\Q$module\E\b/;
    next unless $inside;
    $header .= $line;
    last if $line =~ /^\);/;
  }
  close $in;
  die "$module: no port list ending in a line ');'\n" unless $header =~ /^\);/m;
  open my $stub, '>', "$out/$module.sv" or die "$out/$module.sv: $!\n";
  print $stub "(* blackbox *)\n$header", "endmodule\n";
  close $stub;
}
