	.file	"sht_model.c"
	.text
	.type	config_at, @function
config_at:
.LFB28:
	.cfi_startproc
	movl	config_count(%rip), %eax
	leal	-1(%rax), %edx
	testl	%edx, %edx
	jle	.L2
	movslq	%edx, %rax
	imulq	$38016, %rax, %rax
	addq	configs(%rip), %rax
.L4:
	movq	%rax, %rcx
	cmpq	%rdi, (%rax)
	jle	.L1
	subq	$38016, %rax
	subl	$1, %edx
	jne	.L4
.L2:
	movq	configs(%rip), %rcx
.L1:
	movq	%rcx, %rax
	ret
	.cfi_endproc
.LFE28:
	.size	config_at, .-config_at
	.type	all_decided, @function
all_decided:
.LFB45:
	.cfi_startproc
	movl	80(%rdi), %eax
	addl	88(%rdi), %eax
	cltq
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,8), %rax
	salq	$3, %rax
	addq	packets(%rip), %rax
	movl	-184(%rax), %eax
	ret
	.cfi_endproc
.LFE45:
	.size	all_decided, .-all_decided
	.type	correction_seen, @function
correction_seen:
.LFB55:
	.cfi_startproc
	movl	88(%rdi), %ecx
	movabsq	$1152921504606846976, %rdx
	testl	%ecx, %ecx
	jle	.L7
	movq	packets(%rip), %r8
	movslq	80(%rdi), %rsi
	leaq	(%rsi,%rsi,4), %rax
	leaq	(%rsi,%rax,8), %rax
	leaq	(%r8,%rax,8), %rax
	movslq	%ecx, %rdx
	addq	%rsi, %rdx
	leaq	(%rdx,%rdx,4), %rcx
	leaq	(%rdx,%rcx,8), %rdx
	leaq	(%r8,%rdx,8), %rdi
	movabsq	$1152921504606846976, %rdx
	jmp	.L11
.L10:
	addq	$328, %rax
	cmpq	%rdi, %rax
	je	.L7
.L11:
	movq	%rax, %rcx
	cmpl	$0, 176(%rax)
	je	.L9
	movq	184(%rax), %rsi
	cmpq	%rsi, %rdx
	cmovg	%rsi, %rdx
.L9:
	cmpl	$0, 236(%rcx)
	je	.L10
	movq	240(%rcx), %rcx
	cmpq	%rcx, %rdx
	cmovg	%rcx, %rdx
	jmp	.L10
.L7:
	movq	%rdx, %rax
	ret
	.cfi_endproc
.LFE55:
	.size	correction_seen, .-correction_seen
	.type	release_view, @function
release_view:
.LFB59:
	.cfi_startproc
	movl	%ecx, %r9d
	cmpl	$0, 236(%rdx)
	je	.L15
	cmpl	$0, 264(%rdx)
	je	.L15
	testl	%r8d, %r8d
	jne	.L25
.L15:
	movl	32(%rsi), %eax
	cmpl	%eax, 32(%rdx)
	je	.L26
.L18:
	cmpl	$1, 156(%rdx)
	je	.L27
.L19:
	movl	72(%rsi), %eax
	cmpl	%eax, 72(%rdx)
	je	.L28
.L20:
	testl	%r8d, %r8d
	je	.L14
	subq	$1, 40(%rdi)
.L14:
	ret
.L25:
	movl	32(%rsi), %eax
	cmpl	%eax, 32(%rdx)
	je	.L29
.L16:
	subq	$1, 40(%rdi)
	ret
.L29:
	movslq	%ecx, %rax
	subq	%rax, (%rdi)
	jmp	.L16
.L26:
	movslq	%r9d, %rax
	subq	%rax, (%rdi)
	cmpl	$0, 156(%rdx)
	jne	.L18
	subq	%rax, 8(%rdi)
	jmp	.L18
.L27:
	movl	160(%rsi), %eax
	cmpl	%eax, 160(%rdx)
	jne	.L19
	movslq	%r9d, %rax
	subq	%rax, 16(%rdi)
	jmp	.L19
.L28:
	movq	packets(%rip), %rsi
	movslq	80(%rdx), %rax
	leaq	(%rax,%rax,4), %rcx
	leaq	(%rax,%rcx,8), %rax
	leaq	(%rsi,%rax,8), %rax
	movl	88(%rax), %ecx
	cmpl	$1, %ecx
	jle	.L21
	cmpl	$0, 120(%rax)
	jne	.L20
	movslq	80(%rax), %r10
	leaq	(%r10,%r10,4), %rax
	leaq	(%r10,%rax,8), %rax
	leaq	(%rsi,%rax,8), %rax
	movslq	%ecx, %rcx
	addq	%r10, %rcx
	leaq	(%rcx,%rcx,4), %r10
	leaq	(%rcx,%r10,8), %rcx
	leaq	(%rsi,%rcx,8), %rsi
	jmp	.L23
.L22:
	addq	$328, %rax
	cmpq	%rsi, %rax
	je	.L21
.L23:
	cmpq	%rax, %rdx
	je	.L22
	cmpl	$0, 144(%rax)
	je	.L22
	cmpl	$0, 148(%rax)
	je	.L22
	cmpl	$0, 228(%rax)
	jne	.L22
	cmpl	$0, 264(%rax)
	jne	.L22
	cmpl	$0, 136(%rax)
	je	.L20
	cmpq	%rdx, %rax
	jnb	.L22
	jmp	.L20
.L21:
	movslq	%r9d, %rax
	movq	32(%rdi), %rdx
	cmpq	%rdx, %rax
	movq	%rdx, %rcx
	cmovle	%rax, %rcx
	subq	%rcx, %rdx
	movq	%rdx, 32(%rdi)
	subq	%rcx, %rax
	subq	%rax, 24(%rdi)
	jmp	.L20
	.cfi_endproc
.LFE59:
	.size	release_view, .-release_view
	.type	move_landing, @function
move_landing:
.LFB75:
	.cfi_startproc
	imull	272(%rdi), %esi
	movslq	%esi, %rsi
	leaq	onchip(%rip), %rdx
	movslq	32(%rdi), %rax
	addq	%rsi, (%rdx,%rax,8)
	leaq	dram_cells(%rip), %rdx
	subq	%rsi, (%rdx,%rax,8)
	ret
	.cfi_endproc
.LFE75:
	.size	move_landing, .-move_landing
	.type	landing_copy, @function
landing_copy:
.LFB88:
	.cfi_startproc
	movl	88(%rdi), %edx
	testl	%edx, %edx
	jle	.L37
	movq	%rdi, %rax
	movslq	%edx, %rdx
	leaq	(%rdx,%rdx,4), %rcx
	leaq	(%rdx,%rcx,8), %rdx
	leaq	(%rdi,%rdx,8), %rcx
	jmp	.L34
.L33:
	addq	$328, %rdi
	cmpq	%rcx, %rdi
	je	.L36
.L34:
	movq	%rdi, %rdx
	cmpl	$0, 236(%rdi)
	je	.L33
	movl	56(%rdi), %r8d
	cmpl	%r8d, 268(%rdi)
	jge	.L33
	cmpl	%esi, 32(%rdi)
	jne	.L33
	jmp	.L31
.L35:
	addq	$328, %rax
	cmpq	%rcx, %rax
	je	.L40
.L36:
	movq	%rax, %rdx
	cmpl	$0, 236(%rax)
	je	.L35
	movl	56(%rax), %esi
	cmpl	%esi, 268(%rax)
	jge	.L35
	jmp	.L31
.L40:
	movl	$0, %edx
.L31:
	movq	%rdx, %rax
	ret
.L37:
	movl	$0, %edx
	jmp	.L31
	.cfi_endproc
.LFE88:
	.size	landing_copy, .-landing_copy
	.type	step_order, @function
step_order:
.LFB104:
	.cfi_startproc
	movq	(%rdi), %rcx
	movq	(%rsi), %rdx
	movl	$-1, %eax
	cmpq	%rdx, %rcx
	jl	.L41
	setg	%al
	movzbl	%al, %eax
.L41:
	ret
	.cfi_endproc
.LFE104:
	.size	step_order, .-step_order
	.type	decide, @function
decide:
.LFB57:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movq	%rsi, %rax
	movq	%rdx, %rsi
	movl	%ecx, %r10d
	movl	72(%rax), %r11d
	movl	28(%rax), %ecx
	movslq	24(%rax), %rdx
	movl	96(%rdi,%rdx,4), %edx
	sarl	%cl, %edx
	movslq	%ecx, %rcx
	movl	24(%rdi,%rcx,4), %r12d
	movl	60(%rax), %r9d
	movl	32(%rax), %ebx
	pxor	%xmm0, %xmm0
	movups	%xmm0, (%r8)
	movq	40(%rsi), %rbp
	movl	$65536, %ecx
	andl	$1, %edx
	jne	.L45
	subq	16(%rdi), %rcx
.L45:
	cmpq	%rcx, %rbp
	jge	.L68
	movslq	%ebx, %rbx
	leaq	(%rdi,%rbx,4), %rbx
	movslq	1152(%rbx), %rcx
	cmpq	%rcx, 8(%rsi)
	jl	.L69
	movslq	%r9d, %r9
	testl	%edx, %edx
	je	.L49
	movslq	%r11d, %rcx
	movslq	144(%rdi,%rcx,4), %rcx
	cmpq	%rcx, 24(%rsi)
	jge	.L50
	movq	%r9, %rcx
	addq	16(%rsi), %rcx
	movslq	%r12d, %r12
	cmpq	56(%rdi,%r12,8), %rcx
	jle	.L60
.L50:
	addq	32(%rsi), %r9
	movslq	%r11d, %r11
	movslq	528(%rdi,%r11,4), %rcx
	movl	$2, %r11d
	cmpq	%rcx, %r9
	jg	.L70
.L51:
	movl	17536(%rbx), %ecx
	testl	%ecx, %ecx
	je	.L56
	movq	(%rsi), %rcx
	movslq	13440(%rbx), %rsi
	leaq	(%rdi,%rsi,4), %rsi
	movslq	1104(%rsi), %r9
	cmpq	%r9, %rcx
	jle	.L63
	movslq	1120(%rsi), %rbx
	cmpq	%rbx, %rcx
	jge	.L57
	movzwl	%r10w, %r10d
	subq	%r9, %rcx
	movslq	1136(%rsi), %rsi
	imulq	%rsi, %rcx
	movl	$65535, %esi
	cmpq	%rsi, %rcx
	cmovg	%rsi, %rcx
	cmpq	%rcx, %r10
	jge	.L64
.L57:
	cmpl	$0, 12(%rdi)
	je	.L58
	cmpl	$0, 40(%rax)
	jne	.L65
.L58:
	movl	$0, %ecx
	testl	%edx, %edx
	jne	.L56
	movl	$4, 12(%r8)
	jmp	.L44
.L68:
	movl	$1, 12(%r8)
.L44:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L69:
	.cfi_restore_state
	movl	$1, (%r8)
	jmp	.L44
.L70:
	movl	$5, 12(%r8)
	jmp	.L44
.L49:
	movq	16(%rsi), %rbp
	movslq	%r12d, %r12
	movq	56(%rdi,%r12,8), %rcx
	leaq	0(%rbp,%r9), %r11
	cmpq	%rcx, %r11
	jg	.L71
	cmpl	$0, 8(%rdi)
	je	.L53
	subq	%rbp, %rcx
	movq	%rcx, %r11
	movl	$0, %ecx
	cmovs	%rcx, %r11
	movl	9344(%rbx), %ebp
	movq	%r11, %r12
	movl	%ebp, %ecx
	salq	%cl, %r12
	movl	%ebp, %ecx
	negl	%ecx
	sarq	%cl, %r11
	movq	%r11, %rcx
	testl	%ebp, %ebp
	cmovns	%r12, %rcx
.L55:
	addq	(%rsi), %r9
	movl	$1, %r11d
	cmpq	%rcx, %r9
	jle	.L51
	movl	$3, 12(%r8)
	jmp	.L44
.L71:
	movl	$2, 12(%r8)
	jmp	.L44
.L53:
	movslq	5248(%rbx), %rcx
	jmp	.L55
.L60:
	movl	%edx, %r11d
	jmp	.L51
.L63:
	movl	$0, %ecx
.L56:
	movl	$1, (%r8)
	movl	%ecx, 4(%r8)
	movl	%r11d, 8(%r8)
	jmp	.L44
.L64:
	movl	$0, %ecx
	jmp	.L56
.L65:
	movl	$1, %ecx
	jmp	.L56
	.cfi_endproc
.LFE57:
	.size	decide, .-decide
	.type	clear_vector, @function
clear_vector:
.LFB24:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movq	%rdi, %rbx
	movq	(%rdi), %rdi
	call	free@PLT
	movq	$0, (%rbx)
	movl	$0, 8(%rbx)
	movl	$0, 12(%rbx)
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE24:
	.size	clear_vector, .-clear_vector
	.type	push, @function
push:
.LFB22:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbx
	movl	%esi, %ebp
	movl	12(%rdi), %eax
	cmpl	%eax, 8(%rdi)
	je	.L79
.L75:
	movq	(%rbx), %rdx
	movl	8(%rbx), %eax
	leal	1(%rax), %ecx
	movl	%ecx, 8(%rbx)
	cltq
	movl	%ebp, (%rdx,%rax,4)
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L79:
	.cfi_restore_state
	leal	(%rax,%rax), %esi
	testl	%eax, %eax
	movl	$64, %eax
	cmove	%eax, %esi
	movl	%esi, 12(%rdi)
	movslq	%esi, %rsi
	salq	$2, %rsi
	movq	(%rdi), %rdi
	call	realloc@PLT
	movq	%rax, (%rbx)
	jmp	.L75
	.cfi_endproc
.LFE22:
	.size	push, .-push
	.type	add_config, @function
add_config:
.LFB30:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	movq	%rdi, %r14
	movl	config_count(%rip), %ebp
	movl	config_size(%rip), %edx
	cmpl	%edx, %ebp
	je	.L117
.L81:
	movslq	%ebp, %rbx
	imulq	$38016, %rbx, %rbx
	addq	configs(%rip), %rbx
	movl	20+raw_global(%rip), %r8d
	movl	%r8d, %eax
	andl	$1, %eax
	movl	%eax, 8(%rbx)
	movl	%r8d, %eax
	shrl	%eax
	andl	$1, %eax
	movl	%eax, 12(%rbx)
	movl	24+raw_global(%rip), %eax
	andl	$131071, %eax
	movl	%eax, %eax
	movq	%rax, 16(%rbx)
	movl	$0, %edx
.L83:
	leal	(%rdx,%rdx), %ecx
	movl	28+raw_global(%rip), %eax
	shrl	%cl, %eax
	andl	$3, %eax
	movl	%eax, 24(%rbx,%rdx,4)
	addq	$1, %rdx
	cmpq	$8, %rdx
	jne	.L83
	movl	128+raw_global(%rip), %eax
	andl	$131071, %eax
	movl	%eax, %eax
	movq	%rax, 56(%rbx)
	movl	132+raw_global(%rip), %eax
	andl	$131071, %eax
	movl	%eax, %eax
	movq	%rax, 64(%rbx)
	movl	136+raw_global(%rip), %eax
	andl	$131071, %eax
	movl	%eax, %eax
	movq	%rax, 72(%rbx)
	movl	140+raw_global(%rip), %eax
	andl	$131071, %eax
	movl	%eax, %eax
	movq	%rax, 80(%rbx)
	movl	176+raw_global(%rip), %eax
	andl	$131071, %eax
	movl	%eax, %eax
	movq	%rax, 88(%rbx)
	movl	$0, %eax
	leaq	256+raw_global(%rip), %rsi
	leaq	64(%rsi), %rcx
.L84:
	movzbl	(%rsi,%rax), %edx
	movl	%edx, 96(%rbx,%rax)
	movzwl	(%rcx,%rax), %edx
	movl	%edx, 120(%rbx,%rax)
	addq	$4, %rax
	cmpq	$24, %rax
	jne	.L84
	leaq	512+raw_global(%rip), %rsi
	leaq	144(%rbx), %rcx
	movl	$516, %eax
	leaq	-512(%rsi), %rdi
.L85:
	movzwl	(%rsi), %edx
	movl	%edx, (%rcx)
	leal	3(%rax), %edx
	testl	%eax, %eax
	cmovns	%eax, %edx
	sarl	$2, %edx
	movslq	%edx, %rdx
	movzwl	(%rdi,%rdx,4), %edx
	movl	%edx, 192(%rcx)
	leal	7(%rax), %edx
	movl	%eax, %r9d
	addl	$4, %r9d
	cmovns	%r9d, %edx
	sarl	$2, %edx
	movslq	%edx, %rdx
	movzwl	(%rdi,%rdx,4), %edx
	movl	%edx, 384(%rcx)
	addq	$16, %rsi
	addq	$4, %rcx
	addl	$16, %eax
	cmpl	$1284, %eax
	jne	.L85
	movl	$0, %edx
	leaq	1536+raw_global(%rip), %rsi
.L86:
	movl	(%rsi,%rdx,8), %eax
	movl	%eax, %ecx
	andl	$1023, %ecx
	movl	%ecx, 720(%rbx,%rdx)
	shrl	$16, %eax
	andl	$2047, %eax
	movl	%eax, 912(%rbx,%rdx)
	addq	$4, %rdx
	cmpq	$192, %rdx
	jne	.L86
	movl	$0, %ecx
	movl	$3076, %eax
	leaq	3072+raw_global(%rip), %rdi
	leaq	-3072(%rdi), %rsi
.L87:
	movzwl	(%rdi,%rcx,4), %edx
	movl	%edx, 1104(%rbx,%rcx)
	leal	3(%rax), %edx
	testl	%eax, %eax
	cmovns	%eax, %edx
	sarl	$2, %edx
	movslq	%edx, %rdx
	movzwl	(%rsi,%rdx,4), %edx
	movl	%edx, 1120(%rbx,%rcx)
	leal	7(%rax), %edx
	movl	%eax, %r9d
	addl	$4, %r9d
	cmovns	%r9d, %edx
	sarl	$2, %edx
	movslq	%edx, %rdx
	movzwl	(%rsi,%rdx,4), %edx
	movl	%edx, 1136(%rbx,%rcx)
	addl	$16, %eax
	addq	$4, %rcx
	cmpq	$16, %rcx
	jne	.L87
	leaq	raw_queue(%rip), %rsi
	leaq	1152(%rbx), %rcx
	leaq	16384(%rsi), %r10
	movl	$-6, %r11d
	andl	$4, %r8d
	movl	$0, %r9d
	jmp	.L91
.L117:
	leal	(%rdx,%rdx), %eax
	testl	%edx, %edx
	movl	$8, %edx
	cmove	%edx, %eax
	movl	%eax, config_size(%rip)
	cltq
	imulq	$38016, %rax, %rsi
	movq	configs(%rip), %rdi
	call	realloc@PLT
	movq	%rax, configs(%rip)
	jmp	.L81
.L88:
	movl	$3, %edi
	cmpl	%edi, %r12d
	cmovle	%r12d, %edi
.L89:
	movl	%edi, 8192(%rdx)
	movl	%eax, %edi
	shrl	$4, %edi
	andl	$3, %edi
	movl	%edi, 12288(%rdx)
	movl	%eax, %edi
	shrl	$6, %edi
	andl	$1, %edi
	movl	%edi, 16384(%rdx)
	movl	$-1, 20480(%rdx)
	shrl	$7, %eax
	andl	$1, %eax
	testl	%r8d, %r8d
	cmove	%r9d, %eax
	movl	%eax, 24576(%rdx)
	addq	$16, %rsi
	addq	$4, %rcx
	cmpq	%r10, %rsi
	je	.L118
.L91:
	movl	(%rsi), %edi
	movl	4(%rsi), %eax
	movl	%eax, %r12d
	andl	$15, %r12d
	movq	%rcx, %rdx
	movzwl	%di, %r13d
	movl	%r13d, (%rcx)
	shrl	$16, %edi
	movl	%edi, 4096(%rcx)
	cmpl	$7, %r12d
	jle	.L88
	subl	$16, %r12d
	movl	%r11d, %edi
	cmpl	$-6, %r12d
	jl	.L89
	jmp	.L88
.L118:
	leaq	28+raw_mcast(%rip), %rdi
	movl	$0, %esi
	jmp	.L94
.L92:
	addq	$4, %rax
	cmpq	%rdi, %rax
	je	.L119
.L93:
	movl	(%rax), %edx
	testl	%edx, %edx
	jns	.L92
	movl	29824(%rbx,%rsi,4), %ecx
	leal	1(%rcx), %r9d
	movl	%r9d, 29824(%rbx,%rsi,4)
	movslq	%ecx, %rcx
	leaq	7712(%rcx,%r8), %rcx
	andl	$1023, %edx
	movl	%edx, (%rbx,%rcx,4)
	jmp	.L92
.L119:
	addq	$1, %rsi
	addq	$28, %rdi
	cmpq	$256, %rsi
	je	.L120
.L94:
	movl	$0, 29824(%rbx,%rsi,4)
	leaq	-28(%rdi), %rax
	movslq	%esi, %rdx
	leaq	0(,%rdx,8), %r8
	subq	%rdx, %r8
	jmp	.L93
.L120:
	movl	$0, %edi
	jmp	.L99
.L96:
	movl	%eax, %edx
	addq	$1, %rax
	cmpl	$1023, %edx
	jg	.L95
	cmpl	%edx, %ecx
	jle	.L95
.L97:
	cmpl	$0, 21628(%rbx,%rax,4)
	jns	.L96
	movl	%esi, 21628(%rbx,%rax,4)
	jmp	.L96
.L95:
	addq	$1, %rdi
	cmpq	$48, %rdi
	je	.L121
.L99:
	movl	720(%rbx,%rdi,4), %eax
	movl	%eax, %ecx
	addl	912(%rbx,%rdi,4), %ecx
	cmpl	$1023, %eax
	jg	.L95
	cmpl	%ecx, %eax
	jge	.L95
	leal	7(%rdi), %esi
	testl	%edi, %edi
	cmovns	%edi, %esi
	sarl	$3, %esi
	addl	$1, %eax
	cltq
	jmp	.L97
.L121:
	movq	%r14, (%rbx)
	movl	$0, %r12d
	leaq	spill_queue(%rip), %r13
	leaq	spill_list(%rip), %r14
	jmp	.L101
.L100:
	addq	$1, %r12
	cmpq	$1024, %r12
	je	.L122
.L101:
	cmpl	$0, 25728(%rbx,%r12,4)
	je	.L100
	cmpl	$0, 0(%r13,%r12,4)
	jne	.L100
	movl	$1, 0(%r13,%r12,4)
	movl	%r12d, %esi
	movq	%r14, %rdi
	call	push
	jmp	.L100
.L122:
	addl	$1, %ebp
	movl	%ebp, config_count(%rip)
	popq	%rbx
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE30:
	.size	add_config, .-add_config
	.type	push_time, @function
push_time:
.LFB23:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbx
	movq	%rsi, %rbp
	movl	12(%rdi), %eax
	cmpl	%eax, 8(%rdi)
	je	.L128
.L124:
	movq	(%rbx), %rdx
	movl	8(%rbx), %eax
	leal	1(%rax), %ecx
	movl	%ecx, 8(%rbx)
	cltq
	movq	%rbp, (%rdx,%rax,8)
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L128:
	.cfi_restore_state
	leal	(%rax,%rax), %esi
	testl	%eax, %eax
	movl	$256, %eax
	cmove	%eax, %esi
	movl	%esi, 12(%rdi)
	movslq	%esi, %rsi
	salq	$3, %rsi
	movq	(%rdi), %rdi
	call	realloc@PLT
	movq	%rax, (%rbx)
	jmp	.L124
	.cfi_endproc
.LFE23:
	.size	push_time, .-push_time
	.type	update_xoff, @function
update_xoff:
.LFB39:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$8, %rsp
	.cfi_def_cfa_offset 64
	movq	%rdx, %rbp
	movq	%rcx, %r13
	leal	7(%rsi), %eax
	testl	%esi, %esi
	cmovns	%esi, %eax
	sarl	$3, %eax
	cltq
	movl	%esi, %ecx
	andl	$7, %ecx
	movl	96(%rdi,%rax,4), %eax
	sarl	%cl, %eax
	movslq	%esi, %rcx
	leaq	xoff_state(%rip), %rdx
	movl	(%rdx,%rcx,4), %edx
	andl	$1, %eax
	jne	.L130
	leaq	xoff_state(%rip), %rax
	movl	$0, (%rax,%rcx,4)
.L129:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L130:
	.cfi_restore_state
	movl	%esi, %ebx
	movl	%r8d, %r12d
	movl	%eax, %r14d
	movslq	%esi, %rax
	leaq	shared_used(%rip), %rcx
	movq	(%rcx,%rax,8), %rcx
	movslq	144(%rdi,%rax,4), %rax
	cmpq	%rax, %rcx
	jge	.L132
	movslq	%esi, %rax
	movslq	336(%rdi,%rax,4), %rax
	cmpq	%rax, %rcx
	jge	.L129
	movl	$0, %r14d
.L132:
	movslq	%ebx, %rax
	leaq	xoff_state(%rip), %rcx
	movl	%r14d, (%rcx,%rax,4)
	cmpl	%r14d, %edx
	je	.L129
	testq	%rbp, %rbp
	js	.L129
	leaq	split_unknown(%rip), %rdx
	cmpl	$0, (%rdx,%rax,4)
	jne	.L129
	movl	xoff_check_count(%rip), %r15d
	movl	xoff_check_size(%rip), %eax
	cmpl	%eax, %r15d
	je	.L137
.L133:
	movslq	%r15d, %rax
	salq	$5, %rax
	addq	xoff_checks(%rip), %rax
	movl	%ebx, (%rax)
	movl	%r14d, 4(%rax)
	movq	%rbp, 8(%rax)
	movq	%r13, 16(%rax)
	movl	%r12d, 24(%rax)
	addl	$1, %r15d
	movl	%r15d, xoff_check_count(%rip)
	jmp	.L129
.L137:
	leal	(%rax,%rax), %esi
	testl	%eax, %eax
	movl	$64, %eax
	cmove	%eax, %esi
	movl	%esi, xoff_check_size(%rip)
	movslq	%esi, %rsi
	salq	$5, %rsi
	movq	xoff_checks(%rip), %rdi
	call	realloc@PLT
	movq	%rax, xoff_checks(%rip)
	jmp	.L133
	.cfi_endproc
.LFE39:
	.size	update_xoff, .-update_xoff
	.type	add_step, @function
add_step:
.LFB102:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movq	%rdi, %r12
	movq	%rsi, %rbp
	movl	step_count(%rip), %ebx
	movl	step_size(%rip), %eax
	cmpl	%eax, %ebx
	je	.L143
.L139:
	movslq	%ebx, %rax
	salq	$4, %rax
	addq	steps(%rip), %rax
	movq	%r12, (%rax)
	movq	%rbp, 8(%rax)
	addl	$1, %ebx
	movl	%ebx, step_count(%rip)
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L143:
	.cfi_restore_state
	leal	(%rax,%rax), %esi
	testl	%eax, %eax
	movl	$1024, %eax
	cmove	%eax, %esi
	movl	%esi, step_size(%rip)
	movslq	%esi, %rsi
	salq	$4, %rsi
	movq	steps(%rip), %rdi
	call	realloc@PLT
	movq	%rax, steps(%rip)
	jmp	.L139
	.cfi_endproc
.LFE102:
	.size	add_step, .-add_step
	.type	add_span, @function
add_span:
.LFB103:
	.cfi_startproc
	testq	%rdx, %rdx
	jle	.L147
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rsi, %rbp
	movq	%rdx, %rbx
	cmpq	%rsi, %rdi
	jg	.L144
	movq	%rdx, %rsi
	call	add_step
	movabsq	$1152921504606846975, %rax
	cmpq	%rax, %rbp
	jle	.L150
.L144:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L150:
	.cfi_restore_state
	negq	%rbx
	movq	%rbx, %rsi
	leaq	1(%rbp), %rdi
	call	add_step
	jmp	.L144
.L147:
	.cfi_def_cfa_offset 8
	.cfi_restore 3
	.cfi_restore 6
	ret
	.cfi_endproc
.LFE103:
	.size	add_span, .-add_span
	.section	.rodata.str1.8,"aMS",@progbits,1
	.align 8
.LC0:
	.string	"MODEL-ERROR cycle %lld: %s (packet %d copy %d of %d queue %d port %d prio %d length %d first beat %lld)\n"
	.align 8
.LC1:
	.string	"MODEL-ERROR cycle %lld: %s (packet %d queue %d port %d prio %d length %d first beat %lld)\n"
	.section	.rodata.str1.1,"aMS",@progbits,1
.LC2:
	.string	"MODEL-ERROR cycle %lld: %s\n"
	.text
	.type	report, @function
report:
.LFB25:
	.cfi_startproc
	movl	error_count(%rip), %eax
	addl	$1, %eax
	movl	%eax, error_count(%rip)
	cmpl	$25, %eax
	jg	.L157
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	testq	%rdx, %rdx
	je	.L153
	cmpl	$0, 124(%rdx)
	je	.L154
	movl	(%rdx), %ecx
	subq	$8, %rsp
	.cfi_def_cfa_offset 24
	pushq	8(%rdx)
	.cfi_def_cfa_offset 32
	movl	36(%rdx), %eax
	pushq	%rax
	.cfi_def_cfa_offset 40
	movl	28(%rdx), %eax
	pushq	%rax
	.cfi_def_cfa_offset 48
	movl	24(%rdx), %eax
	pushq	%rax
	.cfi_def_cfa_offset 56
	movl	32(%rdx), %eax
	pushq	%rax
	.cfi_def_cfa_offset 64
	movl	88(%rdx), %r9d
	movl	84(%rdx), %r8d
	movq	%rsi, %rdx
	movq	%rdi, %rsi
	leaq	.LC0(%rip), %rdi
	movl	$0, %eax
	call	printf@PLT
	addq	$48, %rsp
	.cfi_def_cfa_offset 16
.L155:
	movq	stdout@GOTPCREL(%rip), %rax
	movq	(%rax), %rdi
	call	fflush@PLT
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L154:
	.cfi_restore_state
	movl	(%rdx), %ecx
	subq	$8, %rsp
	.cfi_def_cfa_offset 24
	pushq	8(%rdx)
	.cfi_def_cfa_offset 32
	movl	36(%rdx), %eax
	pushq	%rax
	.cfi_def_cfa_offset 40
	movl	28(%rdx), %eax
	pushq	%rax
	.cfi_def_cfa_offset 48
	movl	24(%rdx), %r9d
	movl	32(%rdx), %r8d
	movq	%rsi, %rdx
	movq	%rdi, %rsi
	leaq	.LC1(%rip), %rdi
	movl	$0, %eax
	call	printf@PLT
	addq	$32, %rsp
	.cfi_def_cfa_offset 16
	jmp	.L155
.L153:
	movq	%rsi, %rdx
	movq	%rdi, %rsi
	leaq	.LC2(%rip), %rdi
	movl	$0, %eax
	call	printf@PLT
	jmp	.L155
.L157:
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE25:
	.size	report, .-report
	.section	.rodata.str1.8
	.align 8
.LC3:
	.string	"egress of unknown packet id %d on queue %d"
	.align 8
.LC4:
	.string	"copy on queue %d seen at egress more often than the group names it"
	.align 8
.LC5:
	.string	"copy on queue %d, which is not a member of the group"
	.text
	.type	copy_of, @function
copy_of:
.LFB74:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$216, %rsp
	.cfi_def_cfa_offset 240
	movl	%esi, %r8d
	movq	%rdx, %rbx
	movl	%ecx, %edx
	testl	%edi, %edi
	js	.L161
	cmpl	%edi, 8+index_of_id(%rip)
	jle	.L161
	movslq	%edi, %rcx
	movq	index_of_id(%rip), %rsi
	movl	(%rsi,%rcx,4), %ecx
	testl	%ecx, %ecx
	js	.L161
	movslq	%ecx, %rcx
	leaq	(%rcx,%rcx,4), %rax
	leaq	(%rcx,%rax,8), %rcx
	movq	packets(%rip), %rax
	leaq	(%rax,%rcx,8), %rbp
	cmpl	$0, 124(%rbp)
	je	.L160
	movl	88(%rbp), %ecx
	testl	%ecx, %ecx
	jle	.L164
	movq	%rbp, %rax
	movslq	%ecx, %rcx
	leaq	(%rcx,%rcx,4), %rsi
	leaq	(%rcx,%rsi,8), %rcx
	leaq	0(%rbp,%rcx,8), %rsi
	movl	$0, %edi
	movl	$1, %r9d
	jmp	.L167
.L161:
	movl	$0, %ebp
	testl	%edx, %edx
	je	.L178
.L160:
	movq	%rbp, %rax
	addq	$216, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L178:
	.cfi_restore_state
	movq	%rsp, %rbp
	movl	%edi, %ecx
	leaq	.LC3(%rip), %rdx
	movl	$200, %esi
	movq	%rbp, %rdi
	movl	$0, %eax
	call	snprintf@PLT
	movl	$0, %edx
	movq	%rbp, %rsi
	movq	%rbx, %rdi
	call	report
	movl	$0, %ebp
	jmp	.L160
.L166:
	cmpl	$0, 176(%rax)
	je	.L173
	movl	%r9d, %edi
.L165:
	addq	$328, %rax
	cmpq	%rsi, %rax
	je	.L179
.L167:
	cmpl	%r8d, 32(%rax)
	jne	.L165
	testl	%edx, %edx
	je	.L166
	cmpl	$0, 176(%rax)
	je	.L171
	cmpl	$0, 208(%rax)
	js	.L172
	movl	%r9d, %edi
	jmp	.L165
.L171:
	movl	%r9d, %edi
	jmp	.L165
.L179:
	testl	%edx, %edx
	jne	.L174
	testl	%edi, %edi
	je	.L168
	movq	%rsp, %rdi
	movl	%r8d, %ecx
	leaq	.LC4(%rip), %rdx
	movl	$200, %esi
	movl	$0, %eax
	call	snprintf@PLT
.L169:
	movq	%rsp, %rsi
	movq	%rbp, %rdx
	movq	%rbx, %rdi
	call	report
	movl	$0, %ebp
	jmp	.L160
.L172:
	movq	%rax, %rbp
	jmp	.L160
.L173:
	movq	%rax, %rbp
	jmp	.L160
.L174:
	movl	$0, %ebp
	jmp	.L160
.L180:
	movl	$0, %ebp
	jmp	.L160
.L164:
	testl	%edx, %edx
	jne	.L180
.L168:
	movq	%rsp, %rdi
	movl	%r8d, %ecx
	leaq	.LC5(%rip), %rdx
	movl	$200, %esi
	movl	$0, %eax
	call	snprintf@PLT
	jmp	.L169
	.cfi_endproc
.LFE74:
	.size	copy_of, .-copy_of
	.section	.rodata.str1.1
.LC6:
	.string	"%s of unknown packet id %d"
	.text
	.type	packet_of, @function
packet_of:
.LFB82:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$168, %rsp
	.cfi_def_cfa_offset 192
	movq	%rsi, %rbx
	testl	%edi, %edi
	js	.L182
	cmpl	%edi, 8+index_of_id(%rip)
	jle	.L182
	movslq	%edi, %rax
	movq	index_of_id(%rip), %rcx
	movl	(%rcx,%rax,4), %eax
	testl	%eax, %eax
	js	.L182
	cltq
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,8), %rdx
	movq	packets(%rip), %rax
	leaq	(%rax,%rdx,8), %rax
.L181:
	addq	$168, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L182:
	.cfi_restore_state
	movq	%rsp, %rbp
	movl	%edi, %r8d
	movq	%rdx, %rcx
	leaq	.LC6(%rip), %rdx
	movl	$160, %esi
	movq	%rbp, %rdi
	movl	$0, %eax
	call	snprintf@PLT
	movl	$0, %edx
	movq	%rbp, %rsi
	movq	%rbx, %rdi
	call	report
	movl	$0, %eax
	jmp	.L181
	.cfi_endproc
.LFE82:
	.size	packet_of, .-packet_of
	.section	.rodata.str1.1
.LC7:
	.string	"rise"
.LC8:
	.string	"fall"
	.section	.rodata.str1.8
	.align 8
.LC9:
	.string	"o_pfc_xoff[%d] did not %s between cycles %lld and %lld (packet %d)"
	.text
	.type	check_xoff, @function
check_xoff:
.LFB41:
	.cfi_startproc
	cmpl	$0, xoff_check_count(%rip)
	jle	.L204
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$232, %rsp
	.cfi_def_cfa_offset 288
	movl	$0, %ebp
	leaq	xoff_edges(%rip), %r13
	leaq	.LC8(%rip), %r15
	movq	%rdi, %r14
	jmp	.L195
.L209:
	addl	$1, %ebp
	jmp	.L189
.L198:
	addq	$8, %rax
	cmpq	%r10, %rax
	je	.L207
.L193:
	movq	(%rax), %rdx
	movq	%rdx, %rcx
	sarq	%rcx
	movl	%esi, 12(%rsp)
	movl	%edx, %esi
	andl	$1, %esi
	cmpq	%rcx, %rdi
	jl	.L201
	cmpq	%rcx, %r9
	jge	.L198
	cmpl	%esi, %r12d
	jne	.L198
	jmp	.L191
.L207:
	movl	%r8d, %edx
	movl	%esi, %r8d
	jmp	.L190
.L196:
	movl	$0, %r8d
	jmp	.L190
.L201:
	movl	%r8d, %edx
	movl	12(%rsp), %r8d
.L190:
	cmpl	%r8d, %r12d
	je	.L191
	movl	24(%r11), %eax
	testl	%r12d, %r12d
	leaq	.LC7(%rip), %r8
	cmove	%r15, %r8
	leaq	16(%rsp), %r12
	pushq	%rax
	.cfi_def_cfa_offset 296
	pushq	%rdi
	.cfi_def_cfa_offset 304
	movl	%edx, %ecx
	leaq	.LC9(%rip), %rdx
	movl	$200, %esi
	movq	%r12, %rdi
	movl	$0, %eax
	call	snprintf@PLT
	movl	$0, %edx
	movq	%r12, %rsi
	movq	%r14, %rdi
	call	report
	addq	$16, %rsp
	.cfi_def_cfa_offset 288
.L191:
	movq	xoff_checks(%rip), %rdx
	movl	xoff_check_count(%rip), %eax
	subl	$1, %eax
	movl	%eax, xoff_check_count(%rip)
	cltq
	salq	$5, %rax
	addq	%rdx, %rax
	movdqu	(%rax), %xmm0
	movups	%xmm0, (%rdx,%rbx)
	movq	16(%rax), %rsi
	movq	24(%rax), %rdi
	movq	%rsi, 16(%rdx,%rbx)
	movq	%rdi, 24(%rdx,%rbx)
.L189:
	cmpl	xoff_check_count(%rip), %ebp
	jge	.L208
.L195:
	movslq	%ebp, %rbx
	salq	$5, %rbx
	movq	%rbx, %r11
	addq	xoff_checks(%rip), %r11
	cmpq	%r14, 16(%r11)
	jg	.L209
	addl	$1, 36+stats(%rip)
	movq	16(%r11), %rdi
	movq	8(%r11), %r9
	movl	4(%r11), %r12d
	movl	(%r11), %edx
	movslq	%edx, %rax
	salq	$4, %rax
	movl	8(%r13,%rax), %ecx
	testl	%ecx, %ecx
	jle	.L196
	movslq	%edx, %rax
	salq	$4, %rax
	movq	0(%r13,%rax), %rax
	movslq	%ecx, %rcx
	leaq	(%rax,%rcx,8), %r10
	movl	$0, %esi
	movl	%edx, %r8d
	jmp	.L193
.L208:
	addq	$232, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L204:
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	.cfi_restore 13
	.cfi_restore 14
	.cfi_restore 15
	ret
	.cfi_endproc
.LFE41:
	.size	check_xoff, .-check_xoff
	.type	span_peak, @function
span_peak:
.LFB105:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbp
	movq	%rsi, %rbx
	movslq	step_count(%rip), %rsi
	leaq	step_order(%rip), %rcx
	movl	$16, %edx
	movq	steps(%rip), %rdi
	call	qsort@PLT
	movl	step_count(%rip), %esi
	testl	%esi, %esi
	jle	.L219
	movq	steps(%rip), %r9
	movq	%r9, %rax
	movl	$0, %edx
	movl	$0, %ecx
.L212:
	cmpq	%rbp, (%rax)
	jg	.L225
	addl	$1, %edx
	addq	8(%rax), %rcx
	movq	%rcx, %r8
	addq	$16, %rax
	cmpl	%esi, %edx
	jne	.L212
.L210:
	movq	%r8, %rax
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L226:
	.cfi_restore_state
	cmpq	%rcx, %r8
	cmovl	%rcx, %r8
	cmpl	%edx, %esi
	jle	.L210
.L217:
	movslq	%edx, %rax
	salq	$4, %rax
	addq	%r9, %rax
	movq	(%rax), %rdi
	cmpq	%rbx, %rdi
	jg	.L210
	cmpl	%edx, %esi
	jle	.L215
.L218:
	cmpq	%rdi, (%rax)
	jne	.L226
	addl	$1, %edx
	addq	8(%rax), %rcx
	addq	$16, %rax
	cmpl	%esi, %edx
	jne	.L218
.L215:
	cmpq	%rcx, %r8
	cmovl	%rcx, %r8
	jmp	.L210
.L225:
	cmpl	%edx, %esi
	jle	.L221
	movq	%rcx, %r8
	jmp	.L217
.L219:
	movl	$0, %r8d
	jmp	.L210
.L221:
	movq	%rcx, %r8
	jmp	.L210
	.cfi_endproc
.LFE105:
	.size	span_peak, .-span_peak
	.type	charge_span, @function
charge_span:
.LFB108:
	.cfi_startproc
	cmpl	$0, 144(%rdi)
	je	.L244
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbx
	movl	%esi, %ebp
	cmpl	$0, 148(%rdi)
	je	.L227
	testl	%edx, %edx
	je	.L229
	cmpl	$0, 220(%rdi)
	jne	.L227
	cmpl	$0, 320(%rdi)
	jne	.L227
	cmpl	$0, 236(%rdi)
	jne	.L230
	cmpl	$0, 304(%rdi)
	jne	.L231
	cmpl	$0, 176(%rdi)
	je	.L233
	movq	312(%rdi), %rax
	leaq	-1(%rax), %rsi
.L234:
	movslq	56(%rbx), %rdx
	movq	104(%rbx), %rdi
	addq	$4, %rdi
	call	add_span
	jmp	.L227
.L233:
	movq	16(%rdi), %rsi
	jmp	.L234
.L229:
	cmpl	$0, 304(%rdi)
	je	.L235
	movslq	32(%rdi), %rdx
	leaq	abandon_cycle(%rip), %rax
	movq	(%rax,%rdx,8), %rax
	leaq	12(%rax), %rsi
	testq	%rax, %rax
	movabsq	$1152921504606846976, %rax
	cmovs	%rax, %rsi
.L236:
	movslq	60(%rbx), %rdx
	movq	96(%rbx), %rdi
	call	add_span
.L227:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L235:
	.cfi_restore_state
	cmpl	$0, 236(%rdi)
	je	.L237
	testl	%esi, %esi
	jne	.L247
.L237:
	movabsq	$1152921504606846976, %rsi
	cmpl	$0, 176(%rbx)
	je	.L236
	movq	184(%rbx), %rax
	leaq	3(%rax), %rsi
	jmp	.L236
.L247:
	cmpl	$0, 320(%rdi)
	jne	.L237
	movabsq	$1152921504606846976, %rsi
	movl	56(%rdi), %eax
	cmpl	%eax, 276(%rdi)
	jl	.L236
	movq	288(%rdi), %rax
	leaq	12(%rax), %rsi
	jmp	.L236
.L230:
	movslq	56(%rdi), %rdx
	movq	248(%rdi), %rsi
.L238:
	movq	104(%rbx), %rax
	leaq	4(%rax), %rdi
	call	add_span
	testl	%ebp, %ebp
	jne	.L227
	cmpl	$0, 236(%rbx)
	je	.L227
	cmpl	$0, 304(%rbx)
	jne	.L227
	cmpl	$0, 176(%rbx)
	je	.L227
	movl	56(%rbx), %eax
	cmpl	%eax, 268(%rbx)
	jne	.L227
	movslq	%eax, %rdx
	movq	312(%rbx), %rax
	leaq	-1(%rax), %rsi
	movq	256(%rbx), %rdi
	addq	$4, %rdi
	call	add_span
	jmp	.L227
.L231:
	movslq	56(%rdi), %rdx
	movq	16(%rdi), %rsi
	jmp	.L238
.L244:
	.cfi_def_cfa_offset 8
	.cfi_restore 3
	.cfi_restore 6
	ret
	.cfi_endproc
.LFE108:
	.size	charge_span, .-charge_span
	.type	wmark_spans, @function
wmark_spans:
.LFB109:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$40, %rsp
	.cfi_def_cfa_offset 96
	movl	%edi, %eax
	movl	%esi, %r14d
	movl	%edx, %ebx
	cmpl	$0, launches_ready(%rip)
	jne	.L249
	movl	config_count(%rip), %r12d
	movq	packets(%rip), %rbp
	leaq	egress_port(%rip), %r9
	movq	configs(%rip), %rdi
	movslq	%r12d, %rdx
	imulq	$38016, %rdx, %rdx
	addq	%rdi, %rdx
	leaq	credit_times(%rip), %r10
	leaq	24(%rdi), %r13
	movl	%eax, %r11d
	movl	%ebx, %ecx
	jmp	.L250
.L253:
	addq	$4, %rax
	cmpq	%rax, %r15
	je	.L275
.L254:
	movslq	(%rax), %rdi
	leaq	(%rdi,%rdi,4), %r9
	leaq	(%rdi,%r9,8), %rdi
	leaq	0(%rbp,%rdi,8), %rdi
	movslq	64(%rdi), %r9
	addq	%r9, %r8
	movq	%r8, %r9
	subq	%rsi, %r9
	movq	128(%rdi), %rbx
	movq	%rbx, 312(%rdi)
	testq	%r9, %r9
	jle	.L253
	movslq	8(%r10), %r12
	cmpq	%r12, %r9
	jg	.L253
	movq	(%r10), %r12
	movq	-8(%r12,%r9,8), %r9
	cmpq	%r9, %rbx
	jge	.L253
	movq	%r9, 312(%rdi)
	jmp	.L253
.L275:
	movl	12(%rsp), %r12d
	movq	16(%rsp), %r9
	movq	24(%rsp), %rdi
.L252:
	addq	$16, %r9
	addq	$4, %rdi
	addq	$4, %rdx
	addq	$16, %r10
	cmpq	%r13, %rdi
	je	.L255
.L250:
	movq	%rdi, %rax
	movl	$0, %esi
	testl	%r12d, %r12d
	jle	.L256
.L251:
	movslq	120(%rax), %r8
	cmpq	%r8, %rsi
	cmovl	%r8, %rsi
	addq	$38016, %rax
	cmpq	%rdx, %rax
	jne	.L251
.L256:
	movl	8(%r9), %r8d
	testl	%r8d, %r8d
	jle	.L252
	movq	(%r9), %rax
	movslq	%r8d, %r8
	leaq	(%rax,%r8,4), %r15
	movl	$0, %r8d
	movl	%r12d, 12(%rsp)
	movq	%r9, 16(%rsp)
	movq	%rdi, 24(%rsp)
	jmp	.L254
.L255:
	movl	%r11d, %eax
	movl	%ecx, %ebx
	movl	$1, launches_ready(%rip)
.L249:
	movl	$0, step_count(%rip)
	testl	%eax, %eax
	je	.L257
	movl	packet_count(%rip), %eax
	testl	%eax, %eax
	jle	.L248
	movl	$1, %r13d
	movl	%r14d, %ecx
	sall	%cl, %r13d
	cltq
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,8), %r12
	salq	$3, %r12
	movl	$0, %ebp
	jmp	.L265
.L257:
	movslq	%r14d, %rax
	salq	$4, %rax
	leaq	queue_requests(%rip), %rdx
	cmpl	$0, 8(%rdx,%rax)
	jle	.L248
	movl	$0, %ebp
	movslq	%r14d, %rax
	salq	$4, %rax
	movq	%rdx, %r12
	addq	%rax, %r12
.L260:
	movq	(%r12), %rax
	movslq	(%rax,%rbp,4), %rax
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,8), %rdx
	movq	packets(%rip), %rax
	leaq	(%rax,%rdx,8), %rdi
	movl	%ebx, %edx
	movl	$0, %esi
	call	charge_span
	addq	$1, %rbp
	cmpl	%ebp, 8(%r12)
	jg	.L260
.L248:
	addq	$40, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L276:
	.cfi_restore_state
	movl	160(%rdi), %eax
	testl	%ebx, %ebx
	je	.L262
	cmpl	%r14d, %eax
	jne	.L263
	cmpl	%r13d, 308(%rdi)
	jne	.L263
	jmp	.L264
.L262:
	cmpl	%r14d, %eax
	jne	.L266
.L264:
	movl	%ebx, %edx
	movl	$1, %esi
	call	charge_span
.L263:
	addq	$328, %rbp
	cmpq	%rbp, %r12
	je	.L248
.L265:
	movq	%rbp, %rdi
	addq	packets(%rip), %rdi
	cmpl	$1, 156(%rdi)
	je	.L276
	testl	%ebx, %ebx
	jne	.L263
.L266:
	movl	%r13d, %eax
	andl	308(%rdi), %eax
	je	.L263
	jmp	.L264
	.cfi_endproc
.LFE109:
	.size	wmark_spans, .-wmark_spans
	.type	release_correction, @function
release_correction:
.LFB54:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbx
	movq	%rsi, %rdi
	call	config_at
	movq	%rax, %rdi
	movl	60(%rbx), %r8d
	subl	56(%rbx), %r8d
	cmpl	$0, 88(%rbx)
	jle	.L278
	movq	packets(%rip), %rsi
	movl	$0, %edx
	movslq	%r8d, %r10
	leaq	onchip(%rip), %r9
	leaq	min_used(%rip), %r11
	jmp	.L281
.L280:
	cmpl	$1, %ebp
	jne	.L279
	leaq	pool_used(%rip), %rcx
	movslq	160(%rax), %rax
	subq	%r10, (%rcx,%rax,8)
.L279:
	addl	$1, %edx
	cmpl	%edx, 88(%rbx)
	jle	.L278
.L281:
	movl	%edx, %eax
	addl	80(%rbx), %eax
	cltq
	leaq	(%rax,%rax,4), %rcx
	leaq	(%rax,%rcx,8), %rax
	leaq	(%rsi,%rax,8), %rax
	cmpl	$0, 232(%rax)
	jne	.L279
	movl	$1, 232(%rax)
	cmpl	$0, 144(%rax)
	je	.L279
	cmpl	$0, 148(%rax)
	je	.L279
	movl	32(%rax), %ecx
	movslq	%ecx, %rbp
	subq	%r10, (%r9,%rbp,8)
	movl	156(%rax), %ebp
	testl	%ebp, %ebp
	jne	.L280
	movslq	%ecx, %rcx
	subq	%r10, (%r11,%rcx,8)
	jmp	.L279
.L278:
	cmpl	$0, 112(%rbx)
	jne	.L285
.L277:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L285:
	.cfi_restore_state
	movslq	%r8d, %r8
	leaq	hdrm_used(%rip), %rsi
	movslq	72(%rbx), %rdx
	movq	(%rsi,%rdx,8), %rax
	cmpq	%rax, %r8
	movq	%rax, %rcx
	cmovle	%r8, %rcx
	subq	%rcx, %rax
	movq	%rax, (%rsi,%rdx,8)
	leaq	shared_used(%rip), %rax
	subq	%rcx, %r8
	subq	%r8, (%rax,%rdx,8)
	movl	72(%rbx), %esi
	movl	(%rbx), %r8d
	movq	$-1, %rcx
	movq	$-1, %rdx
	call	update_xoff
	jmp	.L277
	.cfi_endproc
.LFE54:
	.size	release_correction, .-release_correction
	.type	class_leave, @function
class_leave:
.LFB47:
	.cfi_startproc
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	subq	$8, %rsp
	.cfi_def_cfa_offset 48
	movq	%rdi, %rbx
	movq	%rsi, %rdi
	movq	%rdx, %rbp
	movq	%rcx, %r12
	movslq	80(%rbx), %rax
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,8), %rdx
	movq	packets(%rip), %rax
	leaq	(%rax,%rdx,8), %r13
	call	config_at
	movq	%rax, %rdi
	movl	116(%r13), %eax
	subl	$1, %eax
	movl	%eax, 116(%r13)
	movl	$0, %edx
	testl	%eax, %eax
	jg	.L286
	cmpl	$0, 120(%r13)
	je	.L291
.L286:
	movl	%edx, %eax
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
.L291:
	.cfi_restore_state
	movl	$1, 120(%r13)
	movslq	56(%rbx), %rax
	leaq	hdrm_used(%rip), %r8
	movslq	72(%rbx), %rcx
	movq	(%r8,%rcx,8), %rdx
	cmpq	%rdx, %rax
	movq	%rdx, %rsi
	cmovle	%rax, %rsi
	subq	%rsi, %rdx
	movq	%rdx, (%r8,%rcx,8)
	leaq	shared_used(%rip), %rdx
	subq	%rsi, %rax
	subq	%rax, (%rdx,%rcx,8)
	movl	72(%rbx), %esi
	movl	(%rbx), %r8d
	movq	%r12, %rcx
	movq	%rbp, %rdx
	call	update_xoff
	movl	$1, %edx
	jmp	.L286
	.cfi_endproc
.LFE47:
	.size	class_leave, .-class_leave
	.section	.rodata.str1.8
	.align 8
.LC10:
	.string	"a packet the model did not admit was written to DRAM"
	.align 8
.LC11:
	.string	"model counter below zero at a spill pop"
	.text
	.type	apply_pop, @function
apply_pop:
.LFB48:
	.cfi_startproc
	cmpl	$0, 264(%rdi)
	jne	.L299
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movq	%rdi, %rbx
	movq	%rsi, %rbp
	cmpl	$0, 228(%rdi)
	jne	.L292
	movl	56(%rdi), %r12d
	cmpl	$0, 144(%rdi)
	je	.L294
	cmpl	$0, 148(%rdi)
	jne	.L295
.L294:
	movq	%rbx, %rdx
	leaq	.LC10(%rip), %rsi
	movq	%rbp, %rdi
	call	report
	movl	$1, 264(%rbx)
.L292:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L295:
	.cfi_restore_state
	movl	$1, 264(%rdi)
	movq	$-1, %rcx
	movq	$-1, %rdx
	call	class_leave
	movq	desc_used(%rip), %rax
	subq	$1, %rax
	movq	%rax, desc_used(%rip)
	movslq	%r12d, %r12
	leaq	dram_cells(%rip), %rdx
	movslq	32(%rbx), %rcx
	addq	%r12, (%rdx,%rcx,8)
	leaq	dram_class(%rip), %rdx
	movslq	72(%rbx), %rcx
	addq	%r12, (%rdx,%rcx,8)
	movslq	72(%rbx), %rcx
	leaq	shared_used(%rip), %rdx
	cmpq	$0, (%rdx,%rcx,8)
	js	.L297
	testq	%rax, %rax
	jns	.L292
.L297:
	movq	%rbx, %rdx
	leaq	.LC11(%rip), %rsi
	movq	%rbp, %rdi
	call	report
	jmp	.L292
.L299:
	.cfi_def_cfa_offset 8
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	ret
	.cfi_endproc
.LFE48:
	.size	apply_pop, .-apply_pop
	.section	.rodata.str1.8
	.align 8
.LC12:
	.string	"model counter below zero at a spill read"
	.text
	.type	apply_read, @function
apply_read:
.LFB49:
	.cfi_startproc
	testl	%esi, %esi
	jle	.L310
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movq	%rdi, %rbx
	movl	%esi, %ebp
	movq	%rdx, %r12
	cmpl	$0, 228(%rdi)
	jne	.L302
	cmpl	$0, 264(%rdi)
	je	.L313
.L304:
	cmpl	$0, 144(%rbx)
	je	.L302
	cmpl	$0, 148(%rbx)
	je	.L302
	movl	280(%rbx), %eax
	movl	56(%rbx), %edx
	leal	(%rax,%rbp), %ecx
	cmpl	%edx, %ecx
	jle	.L305
	subl	%eax, %edx
	movl	%edx, %ebp
	testl	%edx, %edx
	jle	.L302
.L305:
	addl	%ebp, %eax
	movl	%eax, 280(%rbx)
	movl	32(%rbx), %edx
	movslq	%ebp, %rbp
	leaq	onchip(%rip), %rcx
	movslq	%edx, %rsi
	movq	(%rcx,%rsi,8), %rax
	subq	%rbp, %rax
	movq	%rax, (%rcx,%rsi,8)
	movl	156(%rbx), %ecx
	testl	%ecx, %ecx
	jne	.L306
	leaq	min_used(%rip), %rcx
	subq	%rbp, (%rcx,%rsi,8)
.L307:
	testq	%rax, %rax
	js	.L308
	movslq	%edx, %rdx
	leaq	min_used(%rip), %rax
	cmpq	$0, (%rax,%rdx,8)
	js	.L308
	movslq	160(%rbx), %rdx
	leaq	pool_used(%rip), %rax
	cmpq	$0, (%rax,%rdx,8)
	jns	.L302
.L308:
	movq	%rbx, %rdx
	leaq	.LC12(%rip), %rsi
	movq	%r12, %rdi
	call	report
	jmp	.L302
.L313:
	movq	%rdx, %rsi
	call	apply_pop
	cmpl	$0, 264(%rbx)
	jne	.L304
.L302:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L306:
	.cfi_restore_state
	cmpl	$1, %ecx
	jne	.L307
	leaq	pool_used(%rip), %rcx
	movslq	160(%rbx), %rsi
	subq	%rbp, (%rcx,%rsi,8)
	jmp	.L307
.L310:
	.cfi_def_cfa_offset 8
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	ret
	.cfi_endproc
.LFE49:
	.size	apply_read, .-apply_read
	.type	apply_read_events, @function
apply_read_events:
.LFB51:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movq	%rdi, %rbx
	movl	read_ptr(%rip), %eax
	cmpl	read_event_count(%rip), %eax
	jl	.L315
.L314:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L317:
	.cfi_restore_state
	movl	read_ptr(%rip), %eax
	addl	$1, %eax
	movl	%eax, read_ptr(%rip)
	cmpl	read_event_count(%rip), %eax
	jge	.L314
.L315:
	cltq
	salq	$4, %rax
	addq	read_events(%rip), %rax
	movq	8(%rax), %rcx
	cmpq	%rbx, %rcx
	jg	.L314
	movslq	(%rax), %rdx
	leaq	(%rdx,%rdx,4), %rsi
	leaq	(%rdx,%rsi,8), %rsi
	movq	packets(%rip), %rdx
	leaq	(%rdx,%rsi,8), %rdi
	cmpl	$0, 144(%rdi)
	je	.L317
	movl	4(%rax), %esi
	movq	%rcx, %rdx
	call	apply_read
	jmp	.L317
	.cfi_endproc
.LFE51:
	.size	apply_read_events, .-apply_read_events
	.type	apply_landing, @function
apply_landing:
.LFB52:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movl	%esi, %r12d
	subl	272(%rdi), %r12d
	cmpl	$0, 264(%rdi)
	je	.L321
	movq	%rdi, %rbx
	movl	%esi, %ebp
	testl	%r12d, %r12d
	jle	.L321
	movq	256(%rdi), %rdx
	movl	56(%rdi), %esi
	subl	280(%rdi), %esi
	call	apply_read
	movl	%ebp, 272(%rbx)
	movslq	%r12d, %r12
	leaq	onchip(%rip), %rdx
	movslq	32(%rbx), %rax
	addq	%r12, (%rdx,%rax,8)
	addq	%r12, refill_used(%rip)
	leaq	dram_cells(%rip), %rdx
	subq	%r12, (%rdx,%rax,8)
	leaq	dram_class(%rip), %rax
	movslq	72(%rbx), %rdx
	subq	%r12, (%rax,%rdx,8)
	cmpl	%ebp, 56(%rbx)
	je	.L324
.L321:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L324:
	.cfi_restore_state
	cmpl	$0, 296(%rbx)
	jne	.L321
	movl	$1, 296(%rbx)
	addq	$1, desc_used(%rip)
	jmp	.L321
	.cfi_endproc
.LFE52:
	.size	apply_landing, .-apply_landing
	.section	.rodata.str1.8
	.align 8
.LC13:
	.string	"expected drop (reason %d), seen admit; decided in cycles %lld to %lld with %d releases in the window"
	.align 8
.LC14:
	.string	"expected admit (charge %d), seen drop; decided in cycles %lld to %lld with %d releases in the window"
	.align 8
.LC15:
	.string	"expected mark %d, seen mark %d; decided in cycles %lld to %lld with %d releases in the window"
	.text
	.type	compare, @function
compare:
.LFB67:
	.cfi_startproc
	cmpl	$0, 224(%rdi)
	jne	.L352
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	subq	$240, %rsp
	.cfi_def_cfa_offset 272
	movq	%rdi, %rbx
	movq	%rsi, %rbp
	cmpl	$0, 144(%rdi)
	je	.L325
	movl	176(%rdi), %eax
	testl	%eax, %eax
	jne	.L327
	cmpl	$0, 220(%rdi)
	je	.L325
	movl	$1, 224(%rdi)
	cmpl	$0, 148(%rdi)
	jne	.L342
	testl	%eax, %eax
	jne	.L340
	cmpl	$0, 220(%rbx)
	jne	.L335
	jmp	.L325
.L327:
	movl	$1, 224(%rdi)
	cmpl	$0, 220(%rdi)
	jne	.L355
	cmpl	$0, 148(%rdi)
	je	.L340
.L344:
	cmpl	$0, 220(%rbx)
	jne	.L337
.L338:
	movl	212(%rbx), %r8d
	movl	152(%rbx), %ecx
	cmpl	%ecx, %r8d
	jne	.L356
.L325:
	addq	$240, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 32
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L342:
	.cfi_restore_state
	movl	32(%rbx), %r12d
	movslq	%r12d, %rcx
	leaq	abandons(%rip), %rdx
	movl	(%rdx,%rcx,4), %edx
	testl	%edx, %edx
	je	.L331
	cmpl	$0, 236(%rbx)
	jne	.L332
	leaq	abandon_cycle(%rip), %rsi
	movq	(%rsi,%rcx,8), %rcx
	cmpq	%rcx, 16(%rbx)
	jge	.L331
	movslq	%r12d, %rsi
	movl	56(%rbx), %ecx
	leaq	lost_unstaged(%rip), %rdi
	addl	(%rdi,%rsi,4), %ecx
	imull	$175, %edx, %edx
	cmpl	%edx, %ecx
	jg	.L331
	movl	%ecx, (%rdi,%rsi,4)
	addl	$1, 52+stats(%rip)
.L332:
	movq	%rbp, %rsi
	movq	%rbx, %rdi
	call	apply_pop
	movl	56(%rbx), %esi
	subl	280(%rbx), %esi
	movq	%rbp, %rdx
	movq	%rbx, %rdi
	call	apply_read
	movl	272(%rbx), %ecx
	movslq	%ecx, %rax
	leaq	onchip(%rip), %rdx
	movslq	%r12d, %r12
	subq	%rax, (%rdx,%r12,8)
	subq	%rax, refill_used(%rip)
	leaq	dram_cells(%rip), %rdx
	movl	56(%rbx), %eax
	subl	%ecx, %eax
	cltq
	subq	%rax, (%rdx,%r12,8)
	leaq	dram_class(%rip), %rdx
	movslq	72(%rbx), %rcx
	movl	56(%rbx), %eax
	subl	272(%rbx), %eax
	cltq
	subq	%rax, (%rdx,%rcx,8)
	cmpl	$0, 296(%rbx)
	je	.L333
	subq	$1, desc_used(%rip)
.L333:
	movl	$1, 228(%rbx)
	movl	$1, 304(%rbx)
	addl	$1, 48+stats(%rip)
	jmp	.L325
.L337:
	movl	156(%rbx), %ecx
	movq	%rsp, %r12
	subq	$8, %rsp
	.cfi_def_cfa_offset 280
	movl	140(%rbx), %eax
	pushq	%rax
	.cfi_def_cfa_offset 288
	movq	104(%rbx), %r9
	movq	96(%rbx), %r8
	leaq	.LC14(%rip), %rdx
	movl	$240, %esi
	movq	%r12, %rdi
	movl	$0, %eax
	call	snprintf@PLT
	movq	%rbx, %rdx
	movq	%r12, %rsi
	movq	%rbp, %rdi
	call	report
	movq	%r12, %rsp
	.cfi_def_cfa_offset 272
	jmp	.L325
.L356:
	movq	%rsp, %r12
	movl	140(%rbx), %eax
	pushq	%rax
	.cfi_def_cfa_offset 280
	pushq	104(%rbx)
	.cfi_def_cfa_offset 288
	movq	96(%rbx), %r9
	leaq	.LC15(%rip), %rdx
	movl	$240, %esi
	movq	%r12, %rdi
	movl	$0, %eax
	call	snprintf@PLT
	movq	%rbx, %rdx
	movq	%r12, %rsi
	movq	%rbp, %rdi
	call	report
	movq	%r12, %rsp
	.cfi_def_cfa_offset 272
	jmp	.L325
.L331:
	testl	%eax, %eax
	jne	.L344
	cmpl	$0, 220(%rbx)
	je	.L325
	cmpl	$0, 148(%rbx)
	jne	.L337
.L335:
	testl	%eax, %eax
	jne	.L338
	jmp	.L325
.L355:
	cmpl	$0, 148(%rdi)
	jne	.L342
.L340:
	movl	168(%rbx), %ecx
	movq	%rsp, %r12
	subq	$8, %rsp
	.cfi_def_cfa_offset 280
	movl	140(%rbx), %eax
	pushq	%rax
	.cfi_def_cfa_offset 288
	movq	104(%rbx), %r9
	movq	96(%rbx), %r8
	leaq	.LC13(%rip), %rdx
	movl	$240, %esi
	movq	%r12, %rdi
	movl	$0, %eax
	call	snprintf@PLT
	movq	%rbx, %rdx
	movq	%r12, %rsi
	movq	%rbp, %rdi
	call	report
	movq	%r12, %rsp
	.cfi_def_cfa_offset 272
	jmp	.L325
.L352:
	.cfi_def_cfa_offset 8
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	ret
	.cfi_endproc
.LFE67:
	.size	compare, .-compare
	.section	.rodata.str1.8
	.align 8
.LC16:
	.string	"model counter below zero at the launch of a refilled packet"
	.align 8
.LC17:
	.string	"model counter below zero at release"
	.text
	.type	release_launch, @function
release_launch:
.LFB53:
	.cfi_startproc
	cmpl	$0, 228(%rdi)
	jne	.L370
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movq	%rdi, %rbx
	movq	%rsi, %rbp
	movl	56(%rdi), %r12d
	movq	16(%rdi), %rdx
	movq	128(%rdi), %rsi
	movl	$1, 228(%rdi)
	cmpl	$0, 236(%rdi)
	jne	.L373
	movl	32(%rdi), %ecx
	movslq	%r12d, %rax
	leaq	onchip(%rip), %rdi
	movslq	%ecx, %r8
	subq	%rax, (%rdi,%r8,8)
	movl	156(%rbx), %edi
	testl	%edi, %edi
	jne	.L361
	leaq	min_used(%rip), %rdi
	subq	%rax, (%rdi,%r8,8)
.L362:
	movq	184(%rbx), %rax
	leaq	15(%rax), %rcx
	addq	$1, %rdx
	cmpq	%rsi, %rdx
	cmovl	%rsi, %rdx
	movq	%rbp, %rsi
	movq	%rbx, %rdi
	call	class_leave
	movq	desc_used(%rip), %rax
	leaq	-1(%rax), %rdx
	movq	%rdx, desc_used(%rip)
	movl	32(%rbx), %eax
	movslq	%eax, %rsi
	leaq	onchip(%rip), %rcx
	movq	(%rcx,%rsi,8), %rdi
	testq	%rdi, %rdi
	jne	.L363
	movq	%rsi, %rcx
	leaq	queue_unknown(%rip), %rsi
	movl	$0, (%rsi,%rcx,4)
.L363:
	movl	160(%rbx), %ecx
	movslq	%ecx, %r8
	leaq	pool_used(%rip), %rsi
	movq	(%rsi,%r8,8), %rsi
	testq	%rsi, %rsi
	jne	.L364
	movq	%r8, %rcx
	leaq	pool_unknown(%rip), %r8
	movl	$0, (%r8,%rcx,4)
.L364:
	movl	72(%rbx), %ecx
	movslq	%ecx, %r9
	leaq	hdrm_used(%rip), %r8
	cmpq	$0, (%r8,%r9,8)
	jne	.L365
	movq	%r9, %r8
	leaq	shared_used(%rip), %r9
	cmpq	$0, (%r9,%r8,8)
	jne	.L365
	leaq	split_unknown(%rip), %r9
	movl	$0, (%r9,%r8,4)
.L365:
	testq	%rdi, %rdi
	js	.L366
	cltq
	leaq	min_used(%rip), %rdi
	orq	(%rdi,%rax,8), %rsi
	jns	.L374
.L366:
	movq	%rbx, %rdx
	leaq	.LC17(%rip), %rsi
	movq	%rbp, %rdi
	call	report
.L357:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L373:
	.cfi_restore_state
	movq	%rbp, %rsi
	call	apply_pop
	movl	56(%rbx), %esi
	subl	280(%rbx), %esi
	movq	%rbp, %rdx
	movq	%rbx, %rdi
	call	apply_read
	movl	%r12d, %esi
	movq	%rbx, %rdi
	call	apply_landing
	movslq	%r12d, %rax
	leaq	onchip(%rip), %rcx
	movslq	32(%rbx), %rsi
	movq	(%rcx,%rsi,8), %rdx
	subq	%rax, %rdx
	movq	%rdx, (%rcx,%rsi,8)
	movq	refill_used(%rip), %rcx
	subq	%rax, %rcx
	movq	%rcx, refill_used(%rip)
	movq	desc_used(%rip), %rax
	subq	$1, %rax
	movq	%rax, desc_used(%rip)
	orq	%rcx, %rdx
	js	.L368
	testq	%rax, %rax
	jns	.L357
.L368:
	movq	%rbx, %rdx
	leaq	.LC16(%rip), %rsi
	movq	%rbp, %rdi
	call	report
	jmp	.L357
.L361:
	cmpl	$1, %edi
	jne	.L362
	leaq	pool_used(%rip), %rcx
	movslq	160(%rbx), %rdi
	subq	%rax, (%rcx,%rdi,8)
	jmp	.L362
.L374:
	movslq	%ecx, %rcx
	leaq	shared_used(%rip), %rax
	cmpq	$0, (%rax,%rcx,8)
	js	.L366
	testq	%rdx, %rdx
	jns	.L357
	jmp	.L366
.L370:
	.cfi_def_cfa_offset 8
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	ret
	.cfi_endproc
.LFE53:
	.size	release_launch, .-release_launch
	.type	settle_releases, @function
settle_releases:
.LFB95:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$24, %rsp
	.cfi_def_cfa_offset 80
	movq	%rdi, %r14
	cmpl	$0, 8+spill_events(%rip)
	jle	.L376
	movl	$0, %ebx
	leaq	-7(%rdi), %rbp
	jmp	.L378
.L377:
	addq	$1, %rbx
	cmpl	%ebx, 8+spill_events(%rip)
	jle	.L376
.L378:
	movq	spill_events(%rip), %rax
	movslq	(%rax,%rbx,4), %rax
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,8), %rdx
	movq	packets(%rip), %rax
	leaq	(%rax,%rdx,8), %rdi
	movq	240(%rdi), %rsi
	cmpq	%rsi, %rbp
	jle	.L377
	cmpl	$0, 144(%rdi)
	je	.L377
	call	apply_pop
	jmp	.L377
.L376:
	movq	%r14, %rdi
	call	apply_read_events
	cmpl	$0, 8+spill_events(%rip)
	jle	.L379
	movl	$0, %ebx
	leaq	-7(%r14), %rbp
	jmp	.L381
.L380:
	addq	$1, %rbx
	cmpl	%ebx, 8+spill_events(%rip)
	jle	.L379
.L381:
	movq	spill_events(%rip), %rax
	movslq	(%rax,%rbx,4), %rax
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,8), %rdx
	movq	packets(%rip), %rax
	leaq	(%rax,%rdx,8), %rdi
	cmpq	240(%rdi), %rbp
	jle	.L380
	cmpl	$0, 144(%rdi)
	je	.L380
	cmpl	$0, 228(%rdi)
	jne	.L380
	movl	268(%rdi), %esi
	call	apply_landing
	jmp	.L380
.L379:
	movl	release_ptr(%rip), %eax
	cmpl	%eax, 8+egress_all(%rip)
	jle	.L382
	leaq	-7(%r14), %r15
	leaq	certain_beats(%rip), %r13
	leaq	window_ptr(%rip), %r12
	jmp	.L384
.L383:
	movslq	%ebx, %rbx
	movslq	64(%rbp), %rax
	addq	%rax, 0(%r13,%rbx,8)
	addl	$1, (%r12,%rbx,4)
	movl	release_ptr(%rip), %eax
	addl	$1, %eax
	movl	%eax, release_ptr(%rip)
	cmpl	8+egress_all(%rip), %eax
	jge	.L382
.L384:
	cltq
	movq	egress_all(%rip), %rdx
	movslq	(%rdx,%rax,4), %rax
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,8), %rdx
	movq	packets(%rip), %rax
	leaq	(%rax,%rdx,8), %rbp
	movl	200(%rbp), %ebx
	movq	184(%rbp), %rsi
	cmpq	%rsi, %r15
	jle	.L382
	cmpl	$0, 144(%rbp)
	je	.L382
	cmpl	$0, 148(%rbp)
	je	.L383
	subq	$9, %rsi
	movq	%rbp, %rdi
	call	release_launch
	jmp	.L383
.L382:
	movl	correction_ptr(%rip), %ebp
	movl	%ebp, 4(%rsp)
	cmpl	8+corrections(%rip), %ebp
	jge	.L375
	movslq	%ebp, %rax
	movq	%rax, 8(%rsp)
	leaq	0(,%rax,4), %r12
	jmp	.L388
.L387:
	movq	%r15, %rsi
	movq	%rbx, %rdi
	call	release_correction
.L386:
	addl	$1, %ebp
	movl	8+corrections(%rip), %edx
	addq	$4, %r12
	cmpl	%ebp, %edx
	jle	.L397
.L388:
	movq	packets(%rip), %r13
	movq	corrections(%rip), %rax
	movslq	(%rax,%r12), %rax
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,8), %rax
	leaq	0(%r13,%rax,8), %rbx
	cmpl	$0, 232(%rbx)
	jne	.L386
	movq	%rbx, %rdi
	call	all_decided
	testl	%eax, %eax
	je	.L386
	movq	16(%rbx), %r15
	leaq	23(%r15), %rax
	cmpq	%r14, %rax
	jl	.L387
	movq	%rbx, %rdi
	call	correction_seen
	cmpq	%r14, %rax
	jg	.L386
	jmp	.L387
.L397:
	movl	4(%rsp), %ecx
	cmpl	%ecx, %edx
	jle	.L375
	movq	corrections(%rip), %rdi
	leal	1(%rcx), %eax
	cltq
	subl	%ecx, %edx
	movq	8(%rsp), %rcx
	leaq	1(%rcx,%rdx), %r9
	movl	$0, %esi
	movl	$1, %r8d
.L389:
	movslq	-4(%rdi,%rax,4), %rdx
	leaq	(%rdx,%rdx,4), %rcx
	leaq	(%rdx,%rcx,8), %rdx
	cmpl	$0, 232(%r13,%rdx,8)
	je	.L398
	movl	%eax, (%rsp)
	addq	$1, %rax
	movl	%r8d, %esi
	cmpq	%r9, %rax
	jne	.L389
	movl	(%rsp), %eax
	movl	%eax, correction_ptr(%rip)
.L375:
	addq	$24, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L398:
	.cfi_restore_state
	testb	%sil, %sil
	je	.L375
	movl	(%rsp), %eax
	movl	%eax, correction_ptr(%rip)
	jmp	.L375
	.cfi_endproc
.LFE95:
	.size	settle_releases, .-settle_releases
	.type	process_one, @function
process_one:
.LFB70:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$488, %rsp
	.cfi_def_cfa_offset 544
	movq	%rdi, (%rsp)
	movq	%rsi, 168(%rsp)
	movl	48(%rdi), %eax
	movl	%eax, %r10d
	andl	$-3, %r10d
	jne	.L400
	movl	$2, %r9d
	cmpl	$2, %eax
	je	.L401
	cmpl	$1, 124(%rdi)
	sbbq	%r9, %r9
	addq	$2, %r9
.L401:
	movq	(%rsp), %rax
	movq	8(%rax), %rdi
	addq	%rdi, %r9
	subq	$328, %rax
	movq	packets(%rip), %rdx
	cmpq	%rdx, %rax
	jb	.L534
.L404:
	testl	$-3, 48(%rax)
	je	.L403
	subq	$328, %rax
	cmpq	%rdx, %rax
	jnb	.L404
	movq	%r9, %rdx
	jmp	.L402
.L534:
	movq	%r9, %rdx
	jmp	.L402
.L535:
	movl	%r10d, %esi
.L405:
	cmpl	%esi, %r11d
	jge	.L587
	movl	%esi, %r11d
.L409:
	testl	%ebx, %ebx
	js	.L535
	movslq	%ebx, %rax
	movl	%r10d, %esi
	movslq	%r11d, %rbp
	addq	%r9, %rbp
.L406:
	movq	(%r8,%rax,8), %rcx
	cmpq	%rcx, %rdi
	jg	.L405
	cmpq	%rcx, %rbp
	setge	%cl
	movzbl	%cl, %ecx
	addl	%ecx, %esi
	subq	$1, %rax
	testl	%eax, %eax
	jns	.L406
	jmp	.L405
.L587:
	movq	(%rsp), %rdi
	movq	%rdx, 96(%rdi)
	movslq	%r11d, %rax
	addq	%r9, %rax
	movq	%rax, 104(%rdi)
.L400:
	movl	spill_ptr(%rip), %eax
	movq	(%rsp), %rbx
	cmpl	%eax, 8+spill_events(%rip)
	jg	.L412
.L410:
	movq	(%rsp), %r13
	movq	96(%r13), %rdi
	call	apply_read_events
	movl	release_ptr(%rip), %eax
	cmpl	%eax, 8+egress_all(%rip)
	jle	.L413
	leaq	certain_beats(%rip), %rbp
	leaq	window_ptr(%rip), %rbx
	jmp	.L416
.L411:
	movl	spill_ptr(%rip), %eax
	addl	$1, %eax
	movl	%eax, spill_ptr(%rip)
	cmpl	8+spill_events(%rip), %eax
	jge	.L410
.L412:
	cltq
	movq	spill_events(%rip), %rdx
	movslq	(%rdx,%rax,4), %rax
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,8), %rdx
	movq	packets(%rip), %rax
	leaq	(%rax,%rdx,8), %rdi
	movq	240(%rdi), %rsi
	movq	96(%rbx), %rax
	subq	$6, %rax
	cmpq	%rsi, %rax
	jle	.L410
	cmpl	$0, 144(%rdi)
	je	.L411
	call	apply_pop
	jmp	.L411
.L414:
	cmpl	$5, %r14d
	ja	.L415
	movslq	%r14d, %r14
	movslq	64(%r12), %rax
	addq	%rax, 0(%rbp,%r14,8)
	addl	$1, (%rbx,%r14,4)
.L415:
	movl	release_ptr(%rip), %eax
	addl	$1, %eax
	movl	%eax, release_ptr(%rip)
	cmpl	8+egress_all(%rip), %eax
	jge	.L413
.L416:
	cltq
	movq	egress_all(%rip), %rdx
	movslq	(%rdx,%rax,4), %rax
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,8), %rdx
	movq	packets(%rip), %rax
	leaq	(%rax,%rdx,8), %r12
	movl	200(%r12), %r14d
	movq	184(%r12), %rax
	leaq	-1(%rax), %rdx
	cmpq	96(%r13), %rdx
	jg	.L413
	cmpl	$0, 144(%r12)
	je	.L414
	cmpl	$0, 148(%r12)
	je	.L414
	leaq	-9(%rax), %rsi
	movq	%r12, %rdi
	call	release_launch
	jmp	.L414
.L413:
	movl	correction_ptr(%rip), %ebp
	movl	%ebp, 140(%rsp)
	cmpl	8+corrections(%rip), %ebp
	jge	.L417
	movslq	%ebp, %r14
	leaq	0(,%r14,4), %r12
	movq	(%rsp), %rbx
	jmp	.L419
.L418:
	addl	$1, %ebp
	movl	8+corrections(%rip), %edx
	addq	$4, %r12
	cmpl	%ebp, %edx
	jle	.L588
.L419:
	movq	packets(%rip), %r13
	movq	corrections(%rip), %rax
	movslq	(%rax,%r12), %rax
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,8), %rax
	leaq	0(%r13,%rax,8), %r15
	cmpl	$0, 232(%r15)
	jne	.L418
	movl	80(%rbx), %eax
	cmpl	%eax, 80(%r15)
	je	.L418
	movq	%r15, %rdi
	call	all_decided
	testl	%eax, %eax
	je	.L418
	movq	%r15, %rdi
	call	correction_seen
	cmpq	96(%rbx), %rax
	jg	.L418
	movq	16(%r15), %rsi
	movq	%r15, %rdi
	call	release_correction
	jmp	.L418
.L588:
	movl	140(%rsp), %r9d
	cmpl	%r9d, %edx
	jle	.L417
	movq	corrections(%rip), %rdi
	movl	$0, %esi
	movl	$1, %r8d
.L420:
	movslq	(%rdi,%r14,4), %rax
	leaq	(%rax,%rax,4), %rcx
	leaq	(%rax,%rcx,8), %rax
	cmpl	$0, 232(%r13,%rax,8)
	je	.L589
	leal	1(%r14), %r9d
	addq	$1, %r14
	movl	%r8d, %esi
	cmpl	%r14d, %edx
	jg	.L420
	movl	%r9d, 140(%rsp)
	movl	%r9d, correction_ptr(%rip)
	jmp	.L417
.L589:
	testb	%sil, %sil
	je	.L422
	movl	%r9d, correction_ptr(%rip)
.L422:
	movl	%r14d, 140(%rsp)
.L417:
	movq	(%rsp), %rax
	movl	48(%rax), %eax
	cmpl	$1, %eax
	je	.L590
	cmpl	$3, %eax
	je	.L591
	cmpl	$2, %eax
	je	.L426
	movl	config_count(%rip), %eax
	movl	%eax, 136(%rsp)
	testl	%eax, %eax
	jle	.L592
	movslq	140(%rsp), %rax
	movq	%rax, 144(%rsp)
	salq	$2, %rax
	movq	%rax, 152(%rsp)
	movq	$0, 24(%rsp)
	movl	$0, 8(%rsp)
	movl	$0, 56(%rsp)
	movl	$0, 36(%rsp)
	jmp	.L481
.L590:
	addq	$1, len_err_count(%rip)
	movq	(%rsp), %rax
	movl	$1, 144(%rax)
	movl	$0, 148(%rax)
	movq	168(%rsp), %rsi
	movq	%rax, %rdi
	call	compare
	jmp	.L399
.L591:
	addq	$1, qid_err_count(%rip)
	movq	(%rsp), %rax
	movl	$1, 144(%rax)
	movl	$0, 148(%rax)
	movq	168(%rsp), %rsi
	movq	%rax, %rdi
	call	compare
	jmp	.L399
.L592:
	movl	$0, 36(%rsp)
	movl	$0, 56(%rsp)
	jmp	.L528
.L426:
	addq	$1, mcast_discard_count(%rip)
	movq	(%rsp), %rax
	movl	$1, 144(%rax)
	movl	$0, 148(%rax)
	movq	168(%rsp), %rsi
	movq	%rax, %rdi
	call	compare
	jmp	.L399
.L429:
	movq	(%rsp), %rdi
	movq	104(%rdi), %rbx
	movq	%rbx, 16(%rsp)
	leaq	9(%rbx), %rdx
	cmpq	%rdx, 96(%rdi)
	jge	.L432
.L431:
	movq	24(%rsp), %rdi
	leaq	(%rax,%rdi), %rsi
	movq	%rsi, 80(%rsp)
	movq	(%rsp), %rdi
	movq	104(%rdi), %rbx
	leaq	8(%rbx), %r14
	cmpq	%r14, (%rsi)
	jle	.L593
.L432:
	addq	$38016, 24(%rsp)
	movl	136(%rsp), %edi
	cmpl	%edi, 8(%rsp)
	je	.L480
.L481:
	movq	configs(%rip), %rax
	addl	$1, 8(%rsp)
	movl	8(%rsp), %edi
	movl	136(%rsp), %ebx
	cmpl	%ebx, %edi
	jge	.L429
	movq	24(%rsp), %rdi
	movq	(%rsp), %rbx
	movq	96(%rbx), %rbx
	cmpq	%rbx, 38016(%rax,%rdi)
	jg	.L431
	addq	$38016, 24(%rsp)
	jmp	.L481
.L593:
	movslq	28(%rdi), %rax
	movl	24(%rsi,%rax,4), %edx
	movl	%edx, 160(%rdi)
	movl	32(%rdi), %r15d
	movslq	%r15d, %rax
	leaq	onchip(%rip), %rsi
	movq	(%rsi,%rax,8), %rcx
	movq	%rcx, 240(%rsp)
	leaq	min_used(%rip), %rsi
	movq	(%rsi,%rax,8), %rax
	movq	%rax, 248(%rsp)
	movslq	%edx, %rsi
	leaq	pool_used(%rip), %rax
	movq	(%rax,%rsi,8), %rax
	movq	%rax, 256(%rsp)
	movslq	72(%rdi), %rax
	leaq	shared_used(%rip), %rsi
	movq	(%rsi,%rax,8), %rsi
	movq	%rsi, 264(%rsp)
	leaq	hdrm_used(%rip), %rsi
	movq	(%rsi,%rax,8), %rax
	movq	%rax, 272(%rsp)
	movq	desc_used(%rip), %rdi
	movq	%rdi, 280(%rsp)
	movdqa	240(%rsp), %xmm0
	movaps	%xmm0, 192(%rsp)
	movdqa	256(%rsp), %xmm1
	movaps	%xmm1, 208(%rsp)
	movdqa	272(%rsp), %xmm2
	movaps	%xmm2, 224(%rsp)
	movl	8+spill_list(%rip), %esi
	testl	%esi, %esi
	jg	.L594
.L433:
	cmpl	$0, 36(%rsp)
	je	.L595
.L445:
	movl	8+scratch(%rip), %r15d
	testl	%r15d, %r15d
	jle	.L466
	movq	packets(%rip), %r13
	movq	scratch(%rip), %rbp
	movq	%rbp, %r12
	movslq	%r15d, %r15
	salq	$2, %r15
	leaq	0(%rbp,%r15), %r14
	movq	%rbp, %rax
.L467:
	movslq	(%rax), %rdx
	leaq	(%rdx,%rdx,4), %rcx
	leaq	(%rdx,%rcx,8), %rdx
	movl	$1, 136(%r13,%rdx,8)
	addq	$4, %rax
	cmpq	%r14, %rax
	jne	.L467
	movl	$0, %ebx
	leaq	192(%rsp), %rax
	movq	%r12, 16(%rsp)
	movq	%r14, 40(%rsp)
	movq	(%rsp), %r12
	movq	%rax, %r14
.L468:
	movslq	0(%rbp,%rbx), %rax
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,8), %rax
	leaq	0(%r13,%rax,8), %rdx
	movl	56(%rdx), %ecx
	movl	$1, %r8d
	movq	%r12, %rsi
	movq	%r14, %rdi
	call	release_view
	addq	$4, %rbx
	cmpq	%r15, %rbx
	jne	.L468
	movq	16(%rsp), %r12
	movq	40(%rsp), %r14
.L469:
	movslq	(%r12), %rax
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,8), %rax
	movl	$0, 136(%r13,%rax,8)
	addq	$4, %r12
	cmpq	%r14, %r12
	jne	.L469
.L466:
	movl	8+corrections(%rip), %eax
	movl	140(%rsp), %edi
	cmpl	%edi, %eax
	jle	.L470
	movq	packets(%rip), %r13
	movq	corrections(%rip), %rdx
	movq	(%rsp), %rbx
	movq	104(%rbx), %r14
	movq	152(%rsp), %rbx
	leaq	(%rdx,%rbx), %rbp
	subl	%edi, %eax
	movq	144(%rsp), %rdi
	addq	%rdi, %rax
	leaq	(%rdx,%rax,4), %r15
	jmp	.L479
.L594:
	movslq	%r15d, %rax
	leaq	spill_queue(%rip), %r8
	cmpl	$0, (%r8,%rax,4)
	je	.L434
	leaq	queue_fifo_head(%rip), %r8
	movl	(%r8,%rax,4), %r10d
	salq	$4, %rax
	leaq	queue_fifo(%rip), %r8
	movl	8(%r8,%rax), %r9d
	cmpl	%r9d, %r10d
	jge	.L435
	movq	packets(%rip), %r8
	movslq	%r15d, %rax
	salq	$4, %rax
	leaq	queue_fifo(%rip), %r11
	movq	(%r11,%rax), %r11
	movslq	%r10d, %rbp
	leaq	(%r11,%rbp,4), %rax
	subl	%r10d, %r9d
	addq	%rbp, %r9
	leaq	(%r11,%r9,4), %r11
	movl	$0, %r13d
	movl	$0, %ebp
	movl	$1, %r12d
	jmp	.L437
.L436:
	addq	$4, %rax
	cmpq	%r11, %rax
	je	.L596
.L437:
	movslq	(%rax), %r9
	leaq	(%r9,%r9,4), %r10
	leaq	(%r9,%r10,8), %r9
	leaq	(%r8,%r9,8), %r9
	cmpl	$0, 236(%r9)
	je	.L436
	cmpl	$0, 228(%r9)
	jne	.L436
	movl	56(%r9), %r10d
	subl	272(%r9), %r10d
	movslq	%r10d, %r10
	addq	%r10, %rcx
	movl	%r12d, %ebp
	cmpl	$0, 296(%r9)
	jne	.L436
	addq	$1, %rdi
	movl	%r12d, %r13d
	jmp	.L436
.L596:
	testb	%r13b, %r13b
	je	.L438
	movq	%rdi, 280(%rsp)
.L438:
	testb	%bpl, %bpl
	je	.L435
	movq	%rcx, 240(%rsp)
.L435:
	subq	$-128, 240(%rsp)
.L434:
	movslq	%esi, %rsi
	leaq	0(,%rsi,4), %rax
	movq	%rax, 48(%rsp)
	movl	$0, %ecx
	leaq	192(%rsp), %rax
	movq	%rax, 40(%rsp)
	movq	%rbx, 64(%rsp)
	movl	%edx, 16(%rsp)
	movq	%rcx, %r13
	jmp	.L444
.L597:
	movl	56(%rdx), %ecx
	movl	$1, %r8d
	movq	(%rsp), %rsi
	movq	40(%rsp), %rdi
	call	release_view
.L440:
	addq	$4, %rbx
	cmpq	%r12, %rbx
	je	.L439
.L443:
	movq	0(%rbp), %rax
	movslq	(%rax,%rbx), %rax
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,8), %rdx
	movq	packets(%rip), %rax
	leaq	(%rax,%rdx,8), %rdx
	cmpq	16(%rdx), %r14
	jle	.L439
	cmpl	$0, 228(%rdx)
	jne	.L440
	cmpl	$0, 264(%rdx)
	je	.L597
	movl	56(%rdx), %eax
	subl	280(%rdx), %eax
	testl	%eax, %eax
	jle	.L440
	cmpl	32(%rdx), %r15d
	je	.L598
.L442:
	cmpl	$1, 156(%rdx)
	jne	.L440
	movl	16(%rsp), %edi
	cmpl	160(%rdx), %edi
	jne	.L440
	cltq
	subq	%rax, 208(%rsp)
	jmp	.L440
.L598:
	movslq	%eax, %rcx
	subq	%rcx, 192(%rsp)
	cmpl	$0, 156(%rdx)
	jne	.L442
	subq	%rcx, 200(%rsp)
	jmp	.L440
.L439:
	addq	$4, %r13
	movq	48(%rsp), %rax
	cmpq	%rax, %r13
	je	.L599
.L444:
	movq	spill_list(%rip), %rax
	movl	(%rax,%r13), %eax
	movslq	%eax, %rdx
	leaq	queue_fifo_head(%rip), %rdi
	movl	(%rdi,%rdx,4), %esi
	salq	$4, %rdx
	leaq	queue_fifo(%rip), %rdi
	movl	8(%rdi,%rdx), %r12d
	cmpl	%r12d, %esi
	jge	.L439
	movslq	%esi, %rdx
	leaq	0(,%rdx,4), %rbx
	subl	%esi, %r12d
	addq	%rdx, %r12
	salq	$2, %r12
	cltq
	salq	$4, %rax
	leaq	(%rdi,%rax), %rbp
	jmp	.L443
.L599:
	movq	64(%rsp), %rbx
	jmp	.L433
.L595:
	leaq	-1(%rbx), %rax
	movq	%rax, 128(%rsp)
	movq	%rbx, %rdi
	call	config_at
	movq	%rax, 112(%rsp)
	movq	launch_floor(%rip), %rdx
	cmpl	$0, open_records(%rip)
	jne	.L446
	movq	max_egress_last(%rip), %rcx
	movq	168(%rsp), %rdi
	leaq	-1(%rdi), %rax
	subq	%rcx, %rax
	cmpq	$13, %rax
	jle	.L446
	cmpq	last_stall(%rip), %rcx
	jl	.L446
	leaq	-14(%rdi), %rax
	cmpq	%rax, %rdx
	cmovl	%rax, %rdx
.L446:
	movl	$0, 8+scratch(%rip)
	leaq	credit_times(%rip), %r15
	movq	112(%rsp), %rax
	addq	$32, %rax
	movq	%rax, 96(%rsp)
	leaq	egress_port(%rip), %rax
	movq	%rax, 88(%rsp)
	movq	$0, 16(%rsp)
	movq	%rdx, 160(%rsp)
	movq	%r15, %r14
	jmp	.L465
.L608:
	leal	1(%rcx), %esi
	jmp	.L448
.L607:
	movslq	%esi, %rsi
	addq	%rax, %rsi
	leaq	certain_beats(%rip), %rdi
	movq	16(%rsp), %rax
	subq	(%rdi,%rax,8), %rsi
	movq	%rsi, %r15
	leaq	window_ptr(%rip), %rdi
	movl	(%rdi,%rax,4), %r12d
	movq	88(%rsp), %rax
	movq	%rax, %r13
	cmpl	8(%rax), %r12d
	jge	.L450
	movslq	%r12d, %rbp
	salq	$2, %rbp
	movq	%r14, 40(%rsp)
	movq	128(%rsp), %r14
	jmp	.L453
.L601:
	sarq	$3, %rsi
	imull	$-1047552999, %esi, %esi
	leaq	scratch(%rip), %rdi
	call	push
.L452:
	addl	$1, %r12d
	addq	$4, %rbp
	cmpl	8(%r13), %r12d
	jge	.L600
.L453:
	movq	0(%r13), %rax
	movslq	(%rax,%rbp), %rax
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,8), %rsi
	salq	$3, %rsi
	movq	%rsi, %rax
	addq	packets(%rip), %rax
	cmpq	128(%rax), %rbx
	jle	.L579
	cmpq	16(%rax), %r14
	jl	.L580
	movslq	64(%rax), %rdx
	cmpq	%r15, %rdx
	jg	.L581
	subq	%rdx, %r15
	cmpl	$0, 144(%rax)
	je	.L452
	cmpl	$0, 148(%rax)
	je	.L452
	cmpl	$0, 228(%rax)
	jne	.L452
	jmp	.L601
.L600:
	movq	40(%rsp), %r14
.L450:
	cmpl	$0, drained(%rip)
	jne	.L451
	testq	%r15, %r15
	jle	.L451
	movq	quiet_cycle(%rip), %rax
	movq	160(%rsp), %rdi
	cmpq	%rax, %rdi
	cmovge	%rdi, %rax
	cmpq	%rax, %rbx
	jle	.L451
	movq	96(%rsp), %rax
	leaq	-32(%rax), %r12
	movq	%rbx, 176(%rsp)
	movq	112(%rsp), %r9
	movq	%r15, 104(%rsp)
	movq	%r12, %rbx
	movq	128(%rsp), %r12
	movq	16(%rsp), %r10
	movq	%r14, 184(%rsp)
	jmp	.L464
.L604:
	movl	%eax, %ebx
.L457:
	cmpl	%edi, %ebx
	jge	.L455
	movslq	%ebx, %rbp
	salq	$2, %rbp
	movq	104(%rsp), %r15
	movq	%r9, 40(%rsp)
	movq	%rcx, 48(%rsp)
	movq	%rsi, 56(%rsp)
	movq	%r8, 64(%rsp)
	movq	%r10, 72(%rsp)
	jmp	.L460
.L459:
	addl	$1, %ebx
	addq	$4, %rbp
	cmpl	8(%r13), %ebx
	jge	.L602
.L460:
	movq	0(%r13), %rax
	movslq	(%rax,%rbp), %rax
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,8), %rsi
	salq	$3, %rsi
	leaq	(%r14,%rsi), %rax
	cmpl	$0, 228(%rax)
	jne	.L459
	cmpl	$0, 176(%rax)
	jne	.L459
	cmpq	16(%rax), %r12
	jl	.L583
	movslq	64(%rax), %rax
	cmpq	%r15, %rax
	jg	.L584
	subq	%rax, %r15
	sarq	$3, %rsi
	imull	$-1047552999, %esi, %esi
	leaq	scratch(%rip), %rdi
	call	push
	jmp	.L459
.L602:
	movq	40(%rsp), %r9
	movq	48(%rsp), %rcx
	movq	56(%rsp), %rsi
	movq	64(%rsp), %r8
	movq	72(%rsp), %r10
.L455:
	movl	%ecx, %edx
	addq	$1, %rcx
	addq	$16, %rsi
	movl	912(%r8), %eax
	addl	720(%r8), %eax
	cmpl	%edx, %eax
	jle	.L585
	cmpl	$1023, %edx
	jg	.L603
.L462:
	cmpl	%r10d, 21628(%r9,%rcx,4)
	jne	.L455
	leaq	-4+queue_fifo_head(%rip), %rax
	movl	(%rax,%rcx,4), %eax
	movq	%rsi, %r13
	movl	8(%rsi), %edi
	cmpl	%edi, %eax
	jge	.L455
	movq	packets(%rip), %r14
	movq	(%rsi), %r11
	cltq
.L456:
	movslq	(%r11,%rax,4), %rdx
	leaq	(%rdx,%rdx,4), %rbx
	leaq	(%rdx,%rbx,8), %rdx
	cmpl	$0, 228(%r14,%rdx,8)
	je	.L604
	leal	1(%rax), %ebx
	leaq	-4+queue_fifo_head(%rip), %rdx
	movl	%ebx, (%rdx,%rcx,4)
	addq	$1, %rax
	cmpl	%eax, %edi
	jg	.L456
	jmp	.L457
.L583:
	movq	40(%rsp), %r9
	movq	48(%rsp), %rcx
	movq	56(%rsp), %rsi
	movq	64(%rsp), %r8
	movq	72(%rsp), %r10
	jmp	.L455
.L584:
	movq	40(%rsp), %r9
	movq	48(%rsp), %rcx
	movq	56(%rsp), %rsi
	movq	64(%rsp), %r8
	movq	72(%rsp), %r10
	jmp	.L455
.L603:
	movq	120(%rsp), %rbx
	jmp	.L454
.L585:
	movq	120(%rsp), %rbx
.L454:
	addq	$4, %rbx
	movq	96(%rsp), %rax
	cmpq	%rax, %rbx
	je	.L605
.L464:
	movq	%rbx, %r8
	movl	720(%rbx), %eax
	cmpl	$0, 912(%rbx)
	jle	.L454
	cmpl	$1023, %eax
	jg	.L454
	leal	1(%rax), %ecx
	movslq	%ecx, %rcx
	cltq
	salq	$4, %rax
	leaq	queue_fifo(%rip), %rdi
	leaq	(%rax,%rdi), %rsi
	movq	%rbx, 120(%rsp)
	jmp	.L462
.L605:
	movq	176(%rsp), %rbx
	movq	184(%rsp), %r14
	jmp	.L451
.L579:
	movq	40(%rsp), %r14
.L451:
	addq	$1, 16(%rsp)
	movq	16(%rsp), %rax
	addq	$16, %r14
	addq	$32, 96(%rsp)
	addq	$16, 88(%rsp)
	cmpq	$6, %rax
	je	.L606
.L465:
	movq	112(%rsp), %rax
	movq	16(%rsp), %rdi
	movslq	120(%rax,%rdi,4), %rax
	movq	%r14, %rdi
	movl	8(%r14), %edx
	movl	36(%rsp), %esi
.L448:
	cmpl	%esi, %edx
	jle	.L607
	leal	(%rdx,%rsi), %r8d
	movl	%r8d, %ecx
	shrl	$31, %ecx
	addl	%r8d, %ecx
	sarl	%ecx
	movslq	%ecx, %r9
	movq	(%rdi), %r8
	cmpq	(%r8,%r9,8), %rbx
	jge	.L608
	movl	%ecx, %edx
	jmp	.L448
.L580:
	movq	40(%rsp), %r14
	jmp	.L451
.L581:
	movq	40(%rsp), %r14
	jmp	.L451
.L606:
	movl	8+scratch(%rip), %eax
	movl	%eax, 56(%rsp)
	jmp	.L445
.L472:
	addq	$328, %rax
	cmpq	%rcx, %rax
	je	.L471
.L474:
	cmpl	$0, 144(%rax)
	je	.L472
	cmpl	$0, 148(%rax)
	je	.L472
	movl	60(%rbx), %esi
	subl	56(%rbx), %esi
	movq	(%rsp), %rdi
	jmp	.L477
.L610:
	movslq	%esi, %r8
	subq	%r8, 192(%rsp)
	cmpl	$0, 156(%rdx)
	jne	.L476
	subq	%r8, 200(%rsp)
.L475:
	addq	$328, %rdx
	cmpq	%rcx, %rdx
	je	.L609
.L477:
	movq	%rdx, %rax
	cmpl	$0, 144(%rdx)
	je	.L475
	cmpl	$0, 148(%rdx)
	je	.L475
	cmpl	$0, 232(%rdx)
	jne	.L475
	movl	32(%rdi), %r10d
	cmpl	%r10d, 32(%rdx)
	je	.L610
.L476:
	cmpl	$1, 156(%rax)
	jne	.L475
	movl	160(%rdi), %r11d
	cmpl	%r11d, 160(%rax)
	jne	.L475
	movslq	%esi, %rax
	subq	%rax, 208(%rsp)
	jmp	.L475
.L609:
	cmpl	$0, 112(%rbx)
	je	.L478
	movq	(%rsp), %rax
	movl	72(%rax), %eax
	cmpl	%eax, 72(%rbx)
	je	.L611
.L478:
	cmpl	$1, 36(%rsp)
	adcl	$0, 56(%rsp)
.L471:
	addq	$4, %rbp
	cmpq	%r15, %rbp
	je	.L470
.L479:
	movslq	0(%rbp), %rax
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,8), %rax
	leaq	0(%r13,%rax,8), %rbx
	cmpq	%r14, 16(%rbx)
	jge	.L470
	cmpl	$0, 232(%rbx)
	jne	.L471
	movl	80(%rbx), %r12d
	movq	(%rsp), %rax
	cmpl	80(%rax), %r12d
	je	.L471
	movq	%rbx, %rdi
	call	all_decided
	testl	%eax, %eax
	je	.L471
	movl	88(%rbx), %eax
	testl	%eax, %eax
	jle	.L471
	movslq	%r12d, %r12
	leaq	(%r12,%r12,4), %rdx
	leaq	(%r12,%rdx,8), %rdx
	leaq	0(%r13,%rdx,8), %rdx
	cltq
	addq	%r12, %rax
	leaq	(%rax,%rax,4), %rcx
	leaq	(%rax,%rcx,8), %rax
	leaq	0(%r13,%rax,8), %rcx
	movq	%rdx, %rax
	jmp	.L474
.L611:
	movslq	%esi, %rsi
	movq	224(%rsp), %rax
	cmpq	%rax, %rsi
	movq	%rax, %rdx
	cmovle	%rsi, %rdx
	subq	%rdx, %rax
	movq	%rax, 224(%rsp)
	subq	%rdx, %rsi
	subq	%rsi, 216(%rsp)
	jmp	.L478
.L470:
	movl	36(%rsp), %r15d
	cmpl	$6, %r15d
	jg	.L480
	movslq	%r15d, %r14
	movq	%r14, %r12
	salq	$4, %r12
	movzwl	lfsr(%rip), %ebp
	leaq	288(%rsp), %r13
	leaq	240(%rsp), %rdx
	leaq	0(%r13,%r12), %r8
	movl	%ebp, %ecx
	movq	(%rsp), %rsi
	movq	80(%rsp), %rdi
	call	decide
	leal	1(%r15), %ebx
	movq	80(%rsp), %rax
	movq	%rax, 416(%rsp,%r14,8)
	leaq	192(%rsp), %rdx
	leaq	16(%r13,%r12), %r8
	movl	%ebp, %ecx
	movq	(%rsp), %rsi
	movq	%rax, %r14
	movq	%rax, %rdi
	call	decide
	addl	$2, %r15d
	movl	%r15d, 36(%rsp)
	movslq	%ebx, %rbx
	movq	%r14, 416(%rsp,%rbx,8)
	jmp	.L432
.L480:
	movl	36(%rsp), %ecx
	cmpl	$1, %ecx
	jle	.L528
	movl	288(%rsp), %edi
	movl	292(%rsp), %ebx
	movq	416(%rsp), %r12
	leaq	288(%rsp), %r8
	leaq	304(%rsp), %rax
	leaq	424(%rsp), %rsi
	movq	%r8, %r9
	leal	-2(%rcx), %r10d
	salq	$4, %r10
	leaq	320(%rsp,%r10), %r11
	movl	$1, %edx
	movl	$0, %ebp
	movq	(%rsp), %r14
	jmp	.L484
.L613:
	movl	8(%rax), %r15d
	cmpl	%r15d, 296(%rsp)
	jne	.L541
.L483:
	testl	%ecx, %ecx
	je	.L482
	movq	(%rsi), %r13
	movslq	28(%r14), %rcx
	movl	24(%r12,%rcx,4), %r15d
	cmpl	%r15d, 24(%r13,%rcx,4)
	cmovne	%ebp, %edx
	jmp	.L482
.L539:
	movl	$0, %edx
.L482:
	addq	$16, %rax
	addq	$8, %rsi
	cmpq	%rax, %r11
	je	.L612
.L484:
	movl	(%rax), %ecx
	cmpl	%ecx, %edi
	jne	.L539
	testl	%edi, %edi
	je	.L483
	cmpl	4(%rax), %ebx
	je	.L613
	movl	$0, %edx
	jmp	.L482
.L541:
	movl	$0, %edx
	jmp	.L482
.L612:
	testl	%edx, %edx
	jne	.L614
	movq	(%rsp), %rax
	movl	176(%rax), %esi
	testl	%esi, %esi
	jne	.L491
	cmpl	$0, 220(%rax)
	je	.L399
.L491:
	movq	(%rsp), %r10
	movl	$1, 172(%r10)
	addl	$1, 8+stats(%rip)
	movl	%edx, %ecx
	movl	$-1, %eax
	movl	36(%rsp), %edi
	jmp	.L496
.L614:
	movl	300(%rsp), %r11d
	cmpl	$5, %r11d
	sete	%r9b
	leaq	316(%rsp), %rax
	leaq	44(%r8,%r10), %rcx
	movl	$0, %esi
	jmp	.L487
.L486:
	addq	$16, %rax
	cmpq	%rcx, %rax
	je	.L615
.L487:
	testl	%edi, %edi
	jne	.L486
	movl	(%rax), %edx
	cmpl	%r11d, %edx
	je	.L486
	cmpl	$5, %edx
	sete	%dl
	orb	%r9b, %dl
	cmovne	%edx, %esi
	jmp	.L486
.L615:
	testb	%sil, %sil
	je	.L528
	movl	$1, lossless_drop_unknown(%rip)
.L528:
	addl	$1, 4+stats(%rip)
	movq	416(%rsp), %rdi
	movq	(%rsp), %rax
	movl	$0, 308(%rax)
	movl	$0, %eax
	cmpl	$0, 36(%rsp)
	jle	.L490
.L489:
	movslq	%eax, %rdx
	salq	$4, %rdx
	movl	288(%rsp,%rdx), %r9d
	leaq	416(%rsp), %rdx
	leaq	296(%rsp), %rsi
	movslq	36(%rsp), %rcx
	leaq	(%rdx,%rcx,8), %r8
	movq	(%rsp), %r11
	jmp	.L507
.L492:
	cmpl	$0, 220(%r10)
	je	.L495
	cmpl	$0, (%r8)
	cmove	%ecx, %eax
.L495:
	addl	$1, %ecx
	addq	$16, %r8
	cmpl	%edi, %ecx
	jge	.L547
	testl	%eax, %eax
	jns	.L547
.L496:
	testl	%esi, %esi
	je	.L492
	cmpl	$0, (%r8)
	je	.L492
	movl	212(%r10), %ebx
	cmpl	%ebx, 4(%r8)
	cmove	%ecx, %eax
	jmp	.L495
.L547:
	movl	36(%rsp), %r12d
	leal	-1(%r12), %ecx
	testl	%eax, %eax
	cmovs	%ecx, %eax
	leaq	416(%rsp), %rcx
	movslq	%eax, %r8
	movq	%r8, %rsi
	salq	$4, %rsi
	leaq	480(%rsi), %rdi
	leaq	(%rsp,%rdi), %rsi
	leaq	queue_unknown(%rip), %r11
	leaq	pool_unknown(%rip), %rdi
	leaq	split_unknown(%rip), %r10
	movq	(%rsp), %r13
	jmp	.L504
.L501:
	movslq	32(%r13), %rbx
	movl	$1, (%r11,%rbx,4)
	movq	(%rcx), %rbp
	movslq	28(%r13), %rbx
	movslq	24(%rbp,%rbx,4), %rbp
	movl	$1, (%rdi,%rbp,4)
	movq	416(%rsp,%r8,8), %rbp
	movslq	24(%rbp,%rbx,4), %rbx
	movl	$1, (%rdi,%rbx,4)
	movslq	72(%r13), %rbx
	movl	$1, (%r10,%rbx,4)
.L499:
	addl	$1, %edx
	addq	$16, %r9
	addq	$8, %rcx
	cmpl	%r12d, %edx
	je	.L616
.L504:
	cmpl	%edx, %eax
	je	.L499
	movl	(%r9), %ebx
	cmpl	-192(%rsi), %ebx
	jne	.L499
	testl	%ebx, %ebx
	je	.L500
	movl	-184(%rsi), %ebx
	cmpl	%ebx, 8(%r9)
	jne	.L501
	movq	(%rcx), %r14
	movslq	28(%r13), %rbx
	movslq	%eax, %rbp
	movq	416(%rsp,%rbp,8), %rbp
	movl	24(%rbp,%rbx,4), %r15d
	cmpl	%r15d, 24(%r14,%rbx,4)
	jne	.L501
	jmp	.L499
.L506:
	addq	$8, %rdx
	addq	$16, %rsi
	cmpq	%rdx, %r8
	je	.L490
.L507:
	testl	%r9d, %r9d
	je	.L506
	cmpl	$0, -8(%rsi)
	je	.L506
	cmpl	$1, (%rsi)
	jne	.L506
	movq	(%rdx), %rcx
	movslq	28(%r11), %r10
	movl	24(%rcx,%r10,4), %ecx
	movl	$1, %r10d
	sall	%cl, %r10d
	orl	%r10d, 308(%r11)
	jmp	.L506
.L490:
	movslq	%eax, %rdx
	salq	$4, %rdx
	movl	296(%rsp,%rdx), %esi
	movl	$0, %r10d
	cmpl	$2, %esi
	je	.L508
	movq	(%rsp), %rbx
	movslq	60(%rbx), %rdx
	addq	216(%rsp), %rdx
	movslq	72(%rbx), %rcx
	movslq	144(%rdi,%rcx,4), %rcx
	cmpq	%rcx, %rdx
	setge	%r10b
	movzbl	%r10b, %r10d
.L508:
	movl	%r10d, rise_certain(%rip)
	cltq
	salq	$4, %rax
	movl	288(%rsp,%rax), %r8d
	movq	(%rsp), %rdx
	movl	%r8d, 148(%rdx)
	movl	292(%rsp,%rax), %ebx
	movl	%ebx, 152(%rdx)
	movl	%esi, 156(%rdx)
	movl	300(%rsp,%rax), %r9d
	movl	%r9d, 168(%rdx)
	movl	28(%rdx), %ecx
	movslq	%ecx, %rax
	movl	24(%rdi,%rax,4), %r11d
	movl	%r11d, 160(%rdx)
	movslq	24(%rdx), %rax
	movl	96(%rdi,%rax,4), %eax
	sarl	%cl, %eax
	andl	$1, %eax
	movl	%eax, 164(%rdx)
	cmpl	$2, %esi
	jne	.L509
	testl	%r8d, %r8d
	jne	.L617
.L509:
	movq	(%rsp), %rax
	movl	$1, 144(%rax)
	movl	56(%rsp), %ecx
	movl	%ecx, 140(%rax)
	testl	%ecx, %ecx
	jle	.L512
	addl	$1, 56+stats(%rip)
.L512:
	movq	(%rsp), %rax
	cmpl	$0, 124(%rax)
	je	.L513
	addl	$1, 60+stats(%rip)
.L513:
	movq	(%rsp), %rax
	cmpl	$0, 68(%rax)
	je	.L514
	cmpl	$0, 84(%rax)
	jne	.L514
	addq	$1, len_err_count(%rip)
.L514:
	addl	$1, stats(%rip)
	movzwl	lfsr(%rip), %edx
	movl	%edx, %eax
	shrw	$2, %ax
	movl	%edx, %ecx
	shrw	$3, %cx
	xorl	%ecx, %eax
	xorl	%edx, %eax
	movl	%edx, %ecx
	shrw	$5, %cx
	xorl	%ecx, %eax
	sall	$15, %eax
	shrw	%dx
	orl	%edx, %eax
	movw	%ax, lfsr(%rip)
	testl	%r8d, %r8d
	je	.L515
	addl	$1, 12+stats(%rip)
	testl	%ebx, %ebx
	je	.L516
	addl	$1, 20+stats(%rip)
.L516:
	movq	packets(%rip), %rbx
	movq	(%rsp), %rcx
	movslq	80(%rcx), %rax
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,8), %rax
	leaq	(%rbx,%rax,8), %rax
	movq	%rcx, %rdx
	movl	32(%rcx), %ecx
	movslq	60(%rdx), %rdx
	leaq	onchip(%rip), %r8
	movslq	%ecx, %r9
	addq	%rdx, (%r8,%r9,8)
	testl	%esi, %esi
	jne	.L517
	leaq	min_used(%rip), %rsi
	addq	%rdx, (%rsi,%r9,8)
.L518:
	addq	$1, desc_used(%rip)
	addl	$1, 116(%rax)
	cmpl	$0, 112(%rax)
	jne	.L519
	movl	$1, 112(%rax)
	movq	(%rsp), %rax
	cmpl	$2, 156(%rax)
	je	.L618
	leaq	shared_used(%rip), %rax
	movq	(%rsp), %rsi
	movslq	72(%rsi), %rcx
	addq	%rdx, (%rax,%rcx,8)
.L521:
	movq	(%rsp), %rax
	cmpl	$0, 172(%rax)
	jne	.L549
	testl	%r10d, %r10d
	jne	.L522
.L549:
	movq	(%rsp), %rax
	movl	72(%rax), %esi
	movl	(%rax), %r8d
	movq	$-1, %rcx
	movq	$-1, %rdx
	call	update_xoff
.L519:
	movq	(%rsp), %rax
	movq	%rax, %rsi
	subq	%rbx, %rsi
	sarq	$3, %rsi
	movslq	32(%rax), %rdi
	salq	$4, %rdi
	leaq	queue_fifo(%rip), %rax
	addq	%rax, %rdi
	imull	$-1047552999, %esi, %esi
	call	push
.L524:
	movq	168(%rsp), %rsi
	movq	(%rsp), %rdi
	call	compare
.L399:
	addq	$488, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L617:
	.cfi_restore_state
	movl	8+scratch(%rip), %edx
	testl	%edx, %edx
	jle	.L509
	movq	packets(%rip), %r13
	movq	(%rsp), %rax
	movl	72(%rax), %ebp
	movq	scratch(%rip), %rax
	movslq	%edx, %rdx
	leaq	(%rax,%rdx,4), %r12
	leaq	split_unknown(%rip), %r15
	movslq	%ebp, %r14
	jmp	.L511
.L510:
	addq	$4, %rax
	cmpq	%r12, %rax
	je	.L509
.L511:
	movslq	(%rax), %rdx
	leaq	(%rdx,%rdx,4), %rcx
	leaq	(%rdx,%rcx,8), %rdx
	cmpl	%ebp, 72(%r13,%rdx,8)
	jne	.L510
	movl	$1, (%r15,%r14,4)
	jmp	.L510
.L517:
	cmpl	$1, %esi
	jne	.L518
	leaq	pool_used(%rip), %rcx
	movslq	%r11d, %r11
	addq	%rdx, (%rcx,%r11,8)
	jmp	.L518
.L618:
	leaq	hdrm_used(%rip), %rax
	movq	(%rsp), %rsi
	movslq	72(%rsi), %rcx
	addq	%rdx, (%rax,%rcx,8)
	jmp	.L521
.L522:
	movq	(%rsp), %rax
	movq	104(%rax), %rsi
	movq	%rsi, 8(%rsp)
	leaq	16(%rsi), %rcx
	movq	96(%rax), %rdx
	movl	72(%rax), %esi
	movl	(%rax), %r8d
	call	update_xoff
	jmp	.L519
.L515:
	addl	$1, 16+stats(%rip)
	cmpl	$15, %r9d
	jg	.L525
	leal	16(%r9), %eax
	leaq	stats(%rip), %rdx
	cltq
	addl	$1, (%rdx,%rax,4)
.L525:
	cmpl	$5, %r9d
	jne	.L524
	addq	$1, lossless_drop_count(%rip)
	jmp	.L524
.L500:
	movl	12(%r9), %ebp
	movl	-180(%rsi), %ebx
	cmpl	%ebx, %ebp
	je	.L499
	cmpl	$5, %ebx
	je	.L548
	cmpl	$5, %ebp
	jne	.L499
.L548:
	movl	$1, lossless_drop_unknown(%rip)
	jmp	.L499
.L616:
	movslq	%eax, %rdx
	movq	416(%rsp,%rdx,8), %rdi
	movq	(%rsp), %rbx
	movl	$0, 308(%rbx)
	jmp	.L489
.L403:
	movq	96(%rax), %rcx
	leaq	1(%rcx), %rdx
	cmpq	%rcx, %r9
	cmovg	%r9, %rdx
	movq	104(%rax), %rax
	leaq	1(%rax), %rcx
	cmpq	%rax, %r9
	cmovle	%rcx, %r9
.L402:
	subq	$1, %rdi
	movl	8+qstat_reads(%rip), %eax
	leal	-1(%rax), %ebx
	movq	qstat_reads(%rip), %r8
	movl	%r10d, %r11d
	jmp	.L409
	.cfi_endproc
.LFE70:
	.size	process_one, .-process_one
	.type	process, @function
process:
.LFB71:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movq	%rdi, %rbp
	movl	%esi, %r12d
	movl	next_decision(%rip), %eax
	cmpl	packet_count(%rip), %eax
	jl	.L622
	jmp	.L619
.L621:
	movq	%rbp, %rsi
	movq	%rbx, %rdi
	call	process_one
	cmpl	$0, 144(%rbx)
	je	.L619
	movl	next_decision(%rip), %eax
	addl	$1, %eax
	movl	%eax, next_decision(%rip)
	cmpl	packet_count(%rip), %eax
	jge	.L619
.L622:
	cltq
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,8), %rdx
	movq	packets(%rip), %rax
	leaq	(%rax,%rdx,8), %rbx
	movl	%r12d, %eax
	orl	drained(%rip), %eax
	jne	.L621
	movq	16(%rbx), %rax
	addq	$1023, %rax
	cmpq	%rbp, %rax
	jl	.L621
.L619:
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE71:
	.size	process, .-process
	.globl	sht_model_reset
	.type	sht_model_reset, @function
sht_model_reset:
.LFB31:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$8, %rsp
	.cfi_def_cfa_offset 64
	leaq	raw_global(%rip), %rdx
	movl	$0, %ebx
	movl	$512, %ecx
	movq	%rdx, %rdi
	movq	%rbx, %rax
	rep stosq
	movl	$16384, %edx
	movl	$0, %esi
	leaq	raw_queue(%rip), %rdi
	call	memset@PLT
	leaq	raw_mcast(%rip), %rdx
	movl	$896, %ecx
	movq	%rdx, %rdi
	movq	%rbx, %rax
	rep stosq
	movl	$1024, 24+raw_global(%rip)
	movl	$12288, 128+raw_global(%rip)
	movl	$12288, 132+raw_global(%rip)
	movl	$12288, 136+raw_global(%rip)
	movl	$12288, 140+raw_global(%rip)
	movl	$4096, 176+raw_global(%rip)
	movl	$134217728, 288+raw_global(%rip)
	movl	$128, 320+raw_global(%rip)
	movl	$134217728, 292+raw_global(%rip)
	movl	$128, 324+raw_global(%rip)
	movl	$134217728, 296+raw_global(%rip)
	movl	$128, 328+raw_global(%rip)
	movl	$134217728, 300+raw_global(%rip)
	movl	$128, 332+raw_global(%rip)
	movl	$134217728, 304+raw_global(%rip)
	movl	$128, 336+raw_global(%rip)
	movl	$134217728, 308+raw_global(%rip)
	movl	$128, 340+raw_global(%rip)
	leaq	512+raw_global(%rip), %rax
	leaq	768(%rax), %r8
	movq	%rax, %rdx
	leaq	-512(%rax), %rdi
	movl	$516, %esi
	subl	%eax, %esi
.L626:
	movl	$65535, (%rdx)
	leal	(%rsi,%rdx), %ecx
	leal	3(%rcx), %eax
	testl	%ecx, %ecx
	cmovns	%ecx, %eax
	sarl	$2, %eax
	cltq
	movl	$65535, (%rdi,%rax,4)
	addq	$16, %rdx
	cmpq	%r8, %rdx
	jne	.L626
	movq	configs(%rip), %rdi
	call	free@PLT
	movq	$0, configs(%rip)
	movl	$0, config_count(%rip)
	movl	$0, config_size(%rip)
	leaq	spill_queue(%rip), %rdx
	movl	$512, %ecx
	movl	$0, %eax
	movq	%rdx, %rdi
	rep stosq
	leaq	spill_list(%rip), %rdi
	call	clear_vector
	movl	$0, %edi
	call	add_config
	movq	packets(%rip), %rdi
	call	free@PLT
	movq	$0, packets(%rip)
	movl	$0, packet_count(%rip)
	movl	$0, packet_size(%rip)
	leaq	index_of_id(%rip), %rdi
	call	clear_vector
	movl	$0, %ebx
	leaq	queue_requests(%rip), %r15
	leaq	queue_fifo(%rip), %r14
	leaq	queue_fifo_head(%rip), %r13
	leaq	queue_observed(%rip), %r12
.L627:
	leaq	0(,%rbx,4), %rbp
	leaq	0(%rbp,%r15), %rdi
	call	clear_vector
	leaq	0(%rbp,%r14), %rdi
	call	clear_vector
	movl	$0, 0(%r13,%rbx)
	movl	$0, (%r12,%rbx)
	leaq	last_egress_pos(%rip), %rax
	movl	$-1, (%rax,%rbx)
	leaq	onchip(%rip), %rax
	movq	$0, (%rax,%rbx,2)
	leaq	min_used(%rip), %rax
	movq	$0, (%rax,%rbx,2)
	leaq	queue_unknown(%rip), %rax
	movl	$0, (%rax,%rbx)
	addq	$4, %rbx
	cmpq	$4096, %rbx
	jne	.L627
	leaq	egress_all(%rip), %rdi
	call	clear_vector
	leaq	egress_port(%rip), %rbp
	leaq	credit_times(%rip), %rbx
	leaq	certain_beats(%rip), %r13
	leaq	window_ptr(%rip), %r12
	leaq	96(%rbp), %r14
.L628:
	movq	%rbp, %rdi
	call	clear_vector
	movq	(%rbx), %rdi
	call	free@PLT
	movq	$0, (%rbx)
	movl	$0, 8(%rbx)
	movl	$0, 12(%rbx)
	movq	$0, 0(%r13)
	movl	$0, (%r12)
	addq	$16, %rbp
	addq	$16, %rbx
	addq	$8, %r13
	addq	$4, %r12
	cmpq	%r14, %rbp
	jne	.L628
	leaq	corrections(%rip), %rdi
	call	clear_vector
	movl	$0, correction_ptr(%rip)
	movl	$0, release_ptr(%rip)
	movq	$0, pool_used(%rip)
	movl	$0, pool_unknown(%rip)
	movq	$0, 8+pool_used(%rip)
	movl	$0, 4+pool_unknown(%rip)
	movq	$0, 16+pool_used(%rip)
	movl	$0, 8+pool_unknown(%rip)
	movq	$0, 24+pool_used(%rip)
	movl	$0, 12+pool_unknown(%rip)
	movl	$0, xoff_check_count(%rip)
	movl	$0, %eax
	leaq	8+xoff_edges(%rip), %r8
	leaq	shared_used(%rip), %rdi
	leaq	hdrm_used(%rip), %rsi
	leaq	xoff_state(%rip), %rcx
	leaq	split_unknown(%rip), %rdx
.L629:
	movl	$0, (%r8,%rax,4)
	movq	$0, (%rdi,%rax,2)
	movq	$0, (%rsi,%rax,2)
	movl	$0, (%rcx,%rax)
	movl	$0, (%rdx,%rax)
	addq	$4, %rax
	cmpq	$192, %rax
	jne	.L629
	movq	$0, desc_used(%rip)
	movw	$-21279, lfsr(%rip)
	movl	$0, lossless_drop_unknown(%rip)
	movl	$0, next_decision(%rip)
	movl	$0, drained(%rip)
	movq	$-1, quiet_cycle(%rip)
	leaq	stats(%rip), %rdx
	movl	$0, %eax
	movl	$16, %ecx
	movq	%rdx, %rdi
	rep stosq
	movq	$0, len_err_count(%rip)
	movq	$0, mcast_discard_count(%rip)
	movq	$0, qid_err_count(%rip)
	movq	$0, lossless_drop_count(%rip)
	movq	$0, refill_used(%rip)
	leaq	dram_cells(%rip), %rdx
	movl	$1024, %ecx
	movq	%rdx, %rdi
	rep stosq
	leaq	dram_class(%rip), %rdx
	movl	$48, %ecx
	movq	%rdx, %rdi
	rep stosq
	leaq	spill_events(%rip), %rdi
	call	clear_vector
	movl	$0, spill_ptr(%rip)
	movl	$0, read_event_count(%rip)
	movl	$0, read_ptr(%rip)
	movl	$0, open_records(%rip)
	movq	$0, max_egress_last(%rip)
	movq	$-1, last_stall(%rip)
	movq	$0, launch_floor(%rip)
	movl	$0, 8+qstat_reads(%rip)
	pxor	%xmm0, %xmm0
	movaps	%xmm0, window_stats(%rip)
	movl	$0, %eax
	leaq	abandon_cycle(%rip), %rdi
	leaq	abandons(%rip), %rsi
	leaq	lost_unstaged(%rip), %rcx
	leaq	queue_spilled(%rip), %rdx
.L630:
	movq	$-1, (%rdi,%rax,2)
	movl	$0, (%rsi,%rax)
	movl	$0, (%rcx,%rax)
	movl	$0, (%rdx,%rax)
	addq	$4, %rax
	cmpq	$4096, %rax
	jne	.L630
	leaq	8192+wmark_from(%rip), %rax
	leaq	8192+wmark_restart_low(%rip), %rcx
	leaq	8192+wmark_restart_high(%rip), %rdx
	leaq	8192(%rax), %rsi
.L631:
	movq	$-1, (%rax)
	movq	$-1, -8192(%rax)
	movq	$0, (%rcx)
	movq	$0, -8192(%rcx)
	movq	$0, (%rdx)
	movq	$0, -8192(%rdx)
	addq	$8, %rax
	addq	$8, %rcx
	addq	$8, %rdx
	cmpq	%rsi, %rax
	jne	.L631
	movl	$0, launches_ready(%rip)
	movl	$0, at_drain(%rip)
	call	sht_sched_reset@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE31:
	.size	sht_model_reset, .-sht_model_reset
	.globl	sht_model_apb_write
	.type	sht_model_apb_write, @function
sht_model_apb_write:
.LFB32:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movl	%edi, %r8d
	movl	%esi, %r9d
	movl	%edi, %esi
	andl	$1048575, %esi
	movl	$0, %eax
	movl	$0, %edi
	movl	$255, %r10d
	jmp	.L641
.L640:
	addl	$1, %eax
	cmpl	$4, %eax
	je	.L648
.L641:
	btl	%eax, %edx
	jnc	.L640
	leal	0(,%rax,8), %ecx
	movl	%r10d, %r11d
	sall	%cl, %r11d
	orl	%r11d, %edi
	jmp	.L640
.L648:
	cmpl	$4095, %esi
	ja	.L642
	shrl	$2, %esi
	movl	%esi, %esi
	leaq	raw_global(%rip), %rax
	leaq	(%rax,%rsi,4), %r10
	movl	(%rax,%rsi,4), %ecx
.L643:
	movl	%r9d, %eax
	xorl	%ecx, %eax
	andl	%edi, %eax
	xorl	%ecx, %eax
	movl	%eax, (%r10)
.L645:
	movl	%r9d, %esi
	movl	%r8d, %edi
	call	sht_sched_apb_write@PLT
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L642:
	.cfi_restore_state
	leal	-65536(%rsi), %eax
	cmpl	$16383, %eax
	ja	.L644
	shrl	$4, %eax
	movq	%r8, %rcx
	shrq	$2, %rcx
	movl	%eax, %eax
	andl	$3, %ecx
	leaq	(%rcx,%rax,4), %rcx
	leaq	raw_queue(%rip), %rax
	leaq	(%rax,%rcx,4), %r10
	movl	(%rax,%rcx,4), %ecx
	jmp	.L643
.L644:
	subl	$196608, %esi
	cmpl	$8191, %esi
	ja	.L645
	movl	%r8d, %eax
	andl	$31, %eax
	cmpl	$27, %eax
	ja	.L645
	shrl	$5, %esi
	shrl	$2, %eax
	movl	%eax, %ecx
	movl	%esi, %eax
	leaq	0(,%rax,8), %rsi
	subq	%rax, %rsi
	movl	%ecx, %eax
